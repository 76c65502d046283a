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
  int out_vc;
  longint head_in_cycle;
  longint tail_out_cycle;
  longint flit_in_cycle[$];
  longint flit_out_cycle[$];
  bit [`MAR_FLIT_W-1:0] flits_out[$];

  function new();
    expect_port = -1;
    out_port = -1;
    out_vc = -1;
    link_age = -1;
  endfunction

  function int length();
    return flits.size();
  endfunction

  function bit [`MAR_VC_W-1:0] in_vc();
    return {cls[0], in_lane[0]};
  endfunction

  // Read responses of two or more data flits travel without a head flit
  function bit headless();
    return cls == `MAR_CLASS_RSP && !strict && data_flits >= 2;
  endfunction

  // Flit of random bits
  function bit [`MAR_FLIT_W-1:0] random_flit();
    for (int w = 0; w < `MAR_FLIT_W / 32; w++) random_flit[32*w+:32] = $urandom();
  endfunction

  // Fill the flits from the descriptor, with the router fields in the strobe field of the first
  function void build(int node_x, int node_y);
    bit [`MAR_FLIT_W-1:0] first;
    bit [`MAR_FLIT_W-1:0] flit;
    bit [`MAR_FLIT_W-1:0] header;
    bit [`MAR_ADDR_W-1:0] addr;
    bit [`MAR_TYPE_W-1:0] packet_type;
    bit read_data;

    if (cls == `MAR_CLASS_REQ) packet_type = (data_flits == 0) ? `MAR_PKT_RD_REQ : `MAR_PKT_WR_REQ;
    else packet_type = strict ? `MAR_PKT_WR_RSP : `MAR_PKT_RD_RSP;
    read_data = packet_type == `MAR_PKT_RD_RSP;

    // Randomize the header fields the router must carry untouched, the rest of it is zero
    header = random_flit();
    header[`MAR_FLIT_W-1:`MAR_H_USED_W] = '0;
    addr = header[`MAR_H_ADDR];
    addr[31:0] = serial;
    header[`MAR_H_SRC_Y] = src_y;
    header[`MAR_H_TYPE] = packet_type;
    header[`MAR_H_ADDR] = addr;
    if (packet_type != `MAR_PKT_RD_REQ && !(read_data && data_flits == 0))
      header[`MAR_H_FLITS] = data_flits;

    // A read response without data is an error response
    if (read_data)
      header[`MAR_H_RESP] = (data_flits > 0) ? ($urandom_range(1) ? `MAR_RESP_EXOKAY : `MAR_RESP_OKAY)
          : ($urandom_range(1) ? `MAR_RESP_DECERR : `MAR_RESP_SLVERR);

    // Strict packets carry their lane in the header, loose ones any value
    if (strict) header[`MAR_H_LANE] = in_lane;

    // Take a header, or the first data word when the packet has no head flit
    first = headless() ? random_flit() : header;
    first[`MAR_RT_SET] = mar_route_model::admissible(mode, node_x, node_y, src_x, dst_x, dst_y);
    first[`MAR_RT_DST_X] = dst_x;
    first[`MAR_RT_DST_Y] = dst_y;
    first[`MAR_RT_SRC_X] = src_x;
    first[`MAR_RT_MODE] = mode;
    first[`MAR_RT_STRICT] = strict;
    first[`MAR_RT_PATH] = path;
    first[`MAR_RT_PRIO] = prio;
    first[`MAR_RT_HEADER] = !headless();
    first[`MAR_RT_TIME] = $urandom();

    // Interfaces send TIME as zero
    if (in_port == `MAR_PORT_LOCAL) first[`MAR_RT_TIME] = '0;

    flits.delete();
    flits.push_back(first);
    for (int f = headless() ? 1 : 0; f < data_flits; f++) begin
      flit = random_flit();

      // Read data carries no strobes, and the second flit of a headless response the reorder fields
      if (read_data) flit[`MAR_F_STRB] = '0;
      if (headless() && f == 1) flit[`MAR_F_STRB] = header[`MAR_H_ORDER_W-1:0];
      flits.push_back(flit);
    end
  endfunction

  function string describe();
    return $sformatf(
        "pkt %0d in %0d vc %0d mode %0d %s path %0d prio %0d src (%0d,%0d) dst (%0d,%0d) flits %0d%s",
        serial, in_port, in_vc(), mode, strict ? "strict" : "loose", path, prio, src_x, src_y,
        dst_x, dst_y, length(), headless() ? " headless" : "");
  endfunction
endclass
