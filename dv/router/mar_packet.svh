// Router test packet

class mar_packet;
  int serial;
  int in_port;
  int in_lane;
  int cls;
  int mode;
  bit strict;
  bit path;
  bit prio;
  int src_x;
  int src_y;
  int dst_x;
  int dst_y;
  int data_flits;
  int arrival;
  int link_age;
  int expect_port;
  bit [`MAR_FLIT_W-1:0] flits[$];

  // Progress through the router
  int flits_sent;
  int flits_seen;
  int out_port;
  longint head_in_cycle;
  longint tail_out_cycle;
  longint flit_out_cycle[$];

  function new();
    expect_port = -1;
    out_port = -1;
    link_age = -1;
  endfunction

  function int length();
    return flits.size();
  endfunction

  function bit [`MAR_VC_W-1:0] in_vc();
    return {cls[0], in_lane[0]};
  endfunction

  // Fill the head and data flits from the descriptor
  function void build(int node_x, int node_y);
    bit [`MAR_FLIT_W-1:0] head;
    bit [`MAR_FLIT_W-1:0] data;
    bit [`MAR_ADDR_W-1:0] addr;
    bit [`MAR_TYPE_W-1:0] packet_type;

    // Randomize the fields the router must carry untouched
    for (int w = 0; w < `MAR_FLIT_W / 32; w++) head[32*w+:32] = $urandom();
    head[`MAR_FLIT_W-1:`MAR_H_USED_W] = '0;

    // Interfaces send TIME as zero
    if (in_port == `MAR_PORT_LOCAL) head[`MAR_H_TIME] = '0;

    if (cls == `MAR_CLASS_REQ) packet_type = (data_flits == 0) ? `MAR_PKT_RD_REQ : `MAR_PKT_WR_REQ;
    else packet_type = strict ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;

    addr = head[`MAR_H_ADDR];
    addr[31:0] = serial;

    head[`MAR_H_SET] = mar_route_model::admissible(mode, node_x, node_y, src_x, dst_x, dst_y);
    head[`MAR_H_DST_X] = dst_x;
    head[`MAR_H_DST_Y] = dst_y;
    head[`MAR_H_SRC_X] = src_x;
    head[`MAR_H_SRC_Y] = src_y;
    head[`MAR_H_MODE] = mode;
    head[`MAR_H_STRICT] = strict;
    head[`MAR_H_PATH] = path;
    head[`MAR_H_PRIO] = prio;
    head[`MAR_H_TYPE] = packet_type;
    head[`MAR_H_ADDR] = addr;
    if (packet_type != `MAR_PKT_RD_REQ) head[`MAR_H_FLITS] = data_flits;

    // Strict packets carry their lane in the head, loose ones any value
    if (strict) head[`MAR_H_LANE] = in_lane;

    flits.delete();
    flits.push_back(head);
    for (int f = 0; f < data_flits; f++) begin
      for (int w = 0; w < `MAR_FLIT_W / 32; w++) data[32*w+:32] = $urandom();
      flits.push_back(data);
    end
  endfunction

  function string describe();
    return $sformatf(
        "pkt %0d in %0d vc %0d mode %0d %s path %0d prio %0d src (%0d,%0d) dst (%0d,%0d) flits %0d",
        serial, in_port, in_vc(), mode, strict ? "strict" : "loose", path, prio, src_x, src_y,
        dst_x, dst_y, length());
  endfunction
endclass
