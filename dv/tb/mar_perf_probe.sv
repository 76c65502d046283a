// Router performance probe

`include "mar_defs.vh"

module mar_perf_probe (
    input logic clk,
    input logic rst_n,
    input logic [`MAR_COORD_W-1:0] node_x,
    input logic [`MAR_COORD_W-1:0] node_y,
    input logic [`MAR_PORTS-1:0] s_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] s_flit_vc,
    input logic [`MAR_PORTS-1:0] s_flit_head,
    input logic [`MAR_PORTS-1:0] s_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] s_flit_data,
    input logic [`MAR_PORTS-1:0] m_flit_valid,
    input logic [`MAR_PORTS*`MAR_VC_W-1:0] m_flit_vc,
    input logic [`MAR_PORTS-1:0] m_flit_head,
    input logic [`MAR_PORTS-1:0] m_flit_tail,
    input logic [`MAR_PORTS*`MAR_FLIT_W-1:0] m_flit_data,
    input logic m_credit_valid,
    input logic [`MAR_VC_W-1:0] m_credit_vc
);
  import mar_tb_pkg::*;

  typedef logic [`MAR_FLIT_W-1:0] key_t;

  // Arrival cycles per input VC, and the input VC behind each output VC
  longint arrived[`MAR_PORTS][`MAR_NUM_VC][$];
  int head_from[key_t][$];
  int feeds[`MAR_PORTS][`MAR_NUM_VC];

  // Write packets open on the injection and ejection links
  key_t injecting[`MAR_NUM_VC];
  key_t ejecting[`MAR_NUM_VC];
  int ejecting_hops[`MAR_NUM_VC];

  // Flits on the ejection link not yet given back as credits
  int eject_owed[`MAR_NUM_VC];

  // Assemble read responses on the injection and ejection links
  mar_assembler injection = new();
  mar_assembler ejection = new();

  int node;
  bit armed = 0;

  function automatic bit write_request(logic [`MAR_FLIT_W-1:0] head);
    return head[`MAR_RT_HEADER] && head[`MAR_H_TYPE] == `MAR_PKT_WR_REQ;
  endfunction

  function automatic int hops(mar_packet_t head);
    int step_x = head.dst_x - head.src_x;
    int step_y = head.dst_y - head.src_y;
    return (step_x < 0 ? -step_x : step_x) + (step_y < 0 ? -step_y : step_y);
  endfunction

  // Stamp a read response once its reorder fields are known on the injection or ejection link
  task automatic read_response(mar_assembler links, int vc, logic head, logic [`MAR_FLIT_W-1:0] data,
                               mar_trip::stamp_e which);
    mar_packet_t packet;
    logic [`MAR_FLIT_W-1:0] head_flit;
    longint head_cycle;
    mar_identity_t identity;
    if (vc / `MAR_LANES != `MAR_CLASS_RSP) return;
    if (links.take(vc, head, data, packet, head_flit, head_cycle, identity) && packet.kind == `MAR_PKT_RD_RSP)
      mar_perf::note_read_head(packet, which);
  endtask

  // Note an arriving flit
  task automatic arrive(int port, int vc, logic head, logic tail, logic [`MAR_FLIT_W-1:0] data);
    key_t key = mar_flit::key(data);
    bit read_request = head && data[`MAR_RT_HEADER] && data[`MAR_H_TYPE] == `MAR_PKT_RD_REQ;
    arrived[port][vc].push_back(mar_probe::mesh_cycle);
    if (head) head_from[key].push_back(port * `MAR_NUM_VC + vc);

    // Stamp read requests and read responses entering from the interface
    if (port == `MAR_PORT_LOCAL && read_request) mar_perf::note_read_injected(node, mar_flit::decode(data));
    if (port == `MAR_PORT_LOCAL) read_response(injection, vc, head, data, mar_trip::RESPONSE_INJECTED);
    if (port != `MAR_PORT_LOCAL || vc / 2 != 0) return;

    // Count the reorder-buffer slots a read reserves
    if (read_request) mar_perf::read_flits_issued[node] += int'(data[`MAR_H_FLITS]);

    // Time write packets from the injection link
    if (head && write_request(data)) begin
      injecting[vc] = key;
      mar_perf::head_injected[key] = mar_probe::mesh_cycle;
    end
    if (tail && !head && mar_perf::head_injected.exists(injecting[vc]))
      mar_perf::tail_injected[injecting[vc]] = mar_probe::mesh_cycle;
  endtask

  // Match a leaving flit with its arrival and count its wait beyond the three-cycle hop
  task automatic leave(int port, int vc, logic head, logic tail, logic [`MAR_FLIT_W-1:0] data);
    key_t key = mar_flit::key(data);
    int source;
    longint waited;

    // Stamp read requests and read responses leaving to the interface
    if (port == `MAR_PORT_LOCAL && head && data[`MAR_RT_HEADER] && data[`MAR_H_TYPE] == `MAR_PKT_RD_REQ)
      mar_perf::note_read_head(mar_flit::decode(data), mar_trip::REQUEST_EJECTED);
    if (port == `MAR_PORT_LOCAL) read_response(ejection, vc, head, data, mar_trip::RESPONSE_EJECTED);

    if (head) begin
      if (!head_from.exists(key) || head_from[key].size() == 0) return;
      feeds[port][vc] = head_from[key].pop_front();
      if (head_from[key].size() == 0) head_from.delete(key);
      if (port != `MAR_PORT_LOCAL) mar_perf::note_choice(node, int'(node_x), int'(node_y), port, mar_flit::decode(data));
    end
    source = feeds[port][vc];
    if (source < 0 || arrived[source / `MAR_NUM_VC][source % `MAR_NUM_VC].size() == 0) return;
    waited = mar_probe::mesh_cycle - arrived[source / `MAR_NUM_VC][source % `MAR_NUM_VC].pop_front() - 3;
    mar_perf::wait_cycles[node][port][vc / 2] += waited;
    mar_perf::waited_flits[node][port][vc / 2]++;
    if (tail) feeds[port][vc] = -1;
    if (port != `MAR_PORT_LOCAL || vc / 2 != 0) return;

    // Time write packets to the ejection link
    if (head && write_request(data)) begin
      ejecting[vc] = key;
      ejecting_hops[vc] = hops(mar_flit::decode(data));
    end
    if (tail && !head && mar_perf::tail_injected.exists(ejecting[vc])) begin
      mar_perf::note_tail(mar_probe::mesh_cycle - mar_perf::tail_injected[ejecting[vc]] + 1,
                          mar_probe::mesh_cycle - mar_perf::head_injected[ejecting[vc]] + 1, ejecting_hops[vc]);
      mar_perf::tail_injected.delete(ejecting[vc]);
      mar_perf::head_injected.delete(ejecting[vc]);
    end
  endtask

  always @(posedge clk) begin
    node = int'(node_y) * mar_probe::mesh_x + int'(node_x);
    if (!rst_n) begin
      foreach (arrived[port, vc]) begin
        arrived[port][vc].delete();
        feeds[port][vc] = -1;
      end
      head_from.delete();
      injection.clear();
      ejection.clear();
      foreach (eject_owed[vc]) eject_owed[vc] = 0;
      armed = 1;
    end else if (armed) begin
      for (int port = 0; port < `MAR_PORTS; port++)
        if (s_flit_valid[port])
          arrive(port, int'(s_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]), s_flit_head[port], s_flit_tail[port],
                 s_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);
      for (int port = 0; port < `MAR_PORTS; port++)
        if (m_flit_valid[port])
          leave(port, int'(m_flit_vc[port*`MAR_VC_W+:`MAR_VC_W]), m_flit_head[port], m_flit_tail[port],
                m_flit_data[port*`MAR_FLIT_W+:`MAR_FLIT_W]);

      // Count cycles with an ejection VC out of credit
      if (m_flit_valid[`MAR_PORT_LOCAL]) eject_owed[int'(m_flit_vc[`MAR_VC_W-1:0])]++;
      if (m_credit_valid) eject_owed[int'(m_credit_vc)]--;
      for (int class_index = 0; class_index < 2; class_index++)
        if (eject_owed[2*class_index] >= `MAR_VC_DEPTH || eject_owed[2*class_index+1] >= `MAR_VC_DEPTH)
          mar_perf::eject_full_cycles[node][class_index]++;
    end
  end

endmodule
