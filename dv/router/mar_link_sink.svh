// Output link sink

class mar_link_sink;
  virtual mar_router_if vif;
  mar_scoreboard scoreboard;
  int port;
  int min_delay;
  int max_extra;
  int stall_percent;
  bit hold[`MAR_NUM_VC];
  int report;
  int occupancy[`MAR_NUM_VC];
  int owed_vc[$];
  longint owed_ready[$];

  function new(virtual mar_router_if vif, mar_scoreboard scoreboard, int port);
    this.vif = vif;
    this.scoreboard = scoreboard;
    this.port = port;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < `MAR_NUM_VC; v++) begin
      hold[v] = 1'b0;
      occupancy[v] = 0;
    end
    owed_vc.delete();
    owed_ready.delete();
    report = `MAR_MEASURE_FULL;
    min_delay = 2;
    max_extra = 0;
    stall_percent = 0;
  endfunction

  function void hold_class(int cls, bit value);
    hold[{cls[0], 1'b0}] = value;
    hold[{cls[0], 1'b1}] = value;
  endfunction

  function bit empty();
    return owed_vc.size() == 0;
  endfunction

  // A neighbour on a mesh port frees a slot a cycle before the reverse word carries its
  // credit, so free it a cycle early to keep the credit on the wire in the same cycle
  function int slot_lead();
    return (port == `MAR_PORT_LOCAL) ? 0 : 1;
  endfunction

  function void step(longint cycle);
    bit [`MAR_VC_W-1:0] vc;
    bit credit_valid;
    bit [`MAR_VC_W-1:0] credit_vc;

    // Take the flit on the link
    if (vif.m_flit_valid[port]) begin
      vc = vif.m_flit_vc[port];
      if (occupancy[vc] >= `MAR_VC_DEPTH)
        mar_log::error($sformatf("output %0d vc %0d: flit sent with no credit (buffer holds %0d)",
                                 port, vc, occupancy[vc]));
      occupancy[vc]++;
      owed_vc.push_back(vc);
      owed_ready.push_back(cycle + min_delay - slot_lead() + $urandom_range(max_extra));
      scoreboard.observe(port, vc, vif.m_flit_head[port], vif.m_flit_tail[port],
                         vif.m_flit_data[port], cycle);
    end

    // Return at most one credit
    credit_valid = 1'b0;
    credit_vc = $urandom();
    if ($urandom_range(99) >= stall_percent) begin
      for (int i = 0; i < owed_vc.size(); i++) begin
        if (owed_ready[i] <= cycle && !hold[owed_vc[i]]) begin
          credit_valid = 1'b1;
          credit_vc = owed_vc[i];
          occupancy[credit_vc]--;
          owed_vc.delete(i);
          owed_ready.delete(i);
          break;
        end
      end
    end
    vif.m_credit_valid[port] = credit_valid;
    vif.m_credit_vc[port] = credit_vc;

    // Report the class-1 room of the neighbor's output beyond this link
    vif.m_congestion[port] = report[`MAR_CONG_W-1:0];
  endfunction
endclass
