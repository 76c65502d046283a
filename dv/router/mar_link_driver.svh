// Input link driver

class mar_link_driver;
  virtual mar_router_if vif;
  mar_scoreboard scoreboard;
  int port;
  int idle_percent;
  bit alternate;
  int last_vc;
  int flit_vcs[$];
  mar_packet pending[`MAR_NUM_VC][$];
  int credits[`MAR_NUM_VC];
  int flits_sent[`MAR_NUM_VC];
  int credits_back[`MAR_NUM_VC];
  int next_arrival[`MAR_NUM_VC];
  longint flit_cycles[$];
  longint credit_cycles[$];

  function new(virtual mar_router_if vif, mar_scoreboard scoreboard, int port);
    this.vif = vif;
    this.scoreboard = scoreboard;
    this.port = port;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < `MAR_NUM_VC; v++) begin
      pending[v].delete();
      credits[v] = `MAR_VC_DEPTH;
      flits_sent[v] = 0;
      credits_back[v] = 0;
      next_arrival[v] = 0;
    end
    flit_cycles.delete();
    credit_cycles.delete();
    flit_vcs.delete();
    alternate = 0;
    last_vc = -1;
  endfunction

  function void enqueue(mar_packet packet);
    int v = packet.in_vc();
    packet.arrival = next_arrival[v]++;
    pending[v].push_back(packet);
  endfunction

  function bit busy();
    for (int v = 0; v < `MAR_NUM_VC; v++) if (pending[v].size() > 0) return 1;
    return 0;
  endfunction

  function bit credits_home();
    for (int v = 0; v < `MAR_NUM_VC; v++) if (credits[v] != `MAR_VC_DEPTH) return 0;
    return 1;
  endfunction

  // Drive junk while idle so that the router must qualify every field by valid
  function void drive_idle();
    bit [`MAR_FLIT_W-1:0] junk;
    for (int w = 0; w < `MAR_FLIT_W / 32; w++) junk[32*w+:32] = $urandom();
    vif.s_flit_valid[port] = 1'b0;
    vif.s_flit_vc[port] = $urandom();
    vif.s_flit_head[port] = $urandom();
    vif.s_flit_tail[port] = $urandom();
    vif.s_flit_data[port] = junk;
  endfunction

  // A mesh input is driven in the grant cycle of the neighbour's sender, and the flit reaches
  // the link two cycles later. Cycles are kept in link time.
  function int link_ahead();
    return (port == `MAR_PORT_LOCAL) ? 0 : 2;
  endfunction

  function void step(longint cycle);
    bit [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] returned;
    int choices[$];
    int v;
    int index;
    longint start;
    longint age;
    longint at;
    mar_packet packet;

    // Sample the returned credits before this cycle's send
    returned = vif.s_credit_return[port];
    at = cycle + link_ahead();

    // Pick a VC that holds a flit and a credit, while the sender has room
    for (int c = 0; c < `MAR_NUM_VC; c++)
      if (pending[c].size() > 0 && credits[c] > 0 && vif.s_link_ready[port]) choices.push_back(c);

    if (choices.size() > 0 && $urandom_range(99) >= idle_percent) begin
      v = choices[$urandom_range(choices.size() - 1)];

      // Take turns between VCs when asked, as the interface does with its two request lanes
      if (alternate && choices.size() > 1 && v == last_vc) v = choices[0] == last_vc ? choices[1] : choices[0];
      last_vc = v;
      flit_vcs.push_back(v);
      packet = pending[v][0];
      index = packet.flits_sent;

      // Give a packet from a neighbor its chosen age on the link, counted from the cycle it
      // reaches the router. TIME counts whole units, so round the age up to the one the router
      // sees and keep that for the tests.
      if (index == 0 && packet.link_age >= 0 && port != `MAR_PORT_LOCAL) begin
        start = (mar_time_of(at) - packet.link_age) % (1 << `MAR_CYCLE_W);
        if (start < 0) start += 1 << `MAR_CYCLE_W;
        packet.flits[0][`MAR_RT_TIME] = `MAR_TIME_W'(start >> `MAR_TIME_SHIFT);
        age = mar_time_of(at) - (start >> `MAR_TIME_SHIFT << `MAR_TIME_SHIFT);
        if (age < 0) age += 1 << `MAR_CYCLE_W;
        packet.link_age = int'(age);
      end

      // Send one flit
      vif.s_flit_valid[port] = 1'b1;
      vif.s_flit_vc[port] = v;
      vif.s_flit_head[port] = (index == 0);
      vif.s_flit_tail[port] = (index == packet.length() - 1);
      vif.s_flit_data[port] = packet.flits[index];
      credits[v]--;
      flits_sent[v]++;
      flit_cycles.push_back(at);
      scoreboard.flits_in++;

      if (index == 0) packet.head_in_cycle = at;
      packet.flit_in_cycle.push_back(at);
      packet.flits_sent++;
      if (packet.flits_sent == packet.length()) void'(pending[v].pop_front());
    end else begin
      drive_idle();
    end

    // Count the credits at the end of the cycle
    for (int c = 0; c < `MAR_NUM_VC; c++) begin
      int count = int'(returned[`MAR_CREDIT_W*c+:`MAR_CREDIT_W]);
      if (count == 0) continue;
      credits[c] += count;
      credits_back[c] += count;
      repeat (count) credit_cycles.push_back(cycle);
      if (credits[c] > `MAR_VC_DEPTH)
        mar_log::error($sformatf("input %0d vc %0d: credit returned for a flit never sent", port, c));
    end
  endfunction
endclass
