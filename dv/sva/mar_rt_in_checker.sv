// Router input port checker

`include "mar_defs.vh"

module mar_rt_in_checker (
    input logic clk,
    input logic rst_n,

    input logic                                 s_flit_valid,
    input logic [                `MAR_VC_W-1:0] s_flit_vc,
    input logic [              `MAR_NUM_VC-1:0] sa_grant,
    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] vc_count,
    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] front_count,
    input logic                                 grant_any,
    input logic [    `MAR_VC_W+`MAR_SLOT_W-1:0] write_row,
    input logic [    `MAR_VC_W+`MAR_SLOT_W-1:0] read_row,

    input logic [              `MAR_NUM_VC-1:0] vc_routing,
    input logic [              `MAR_NUM_VC-1:0] vc_active,
    input logic [              `MAR_NUM_VC-1:0] front_head,
    input logic [              `MAR_NUM_VC-1:0] front_tail,
    input logic [              `MAR_SLOT_W-1:0] write_pointer[`MAR_NUM_VC],
    input logic [              `MAR_SLOT_W-1:0] read_pointer [`MAR_NUM_VC],
    input logic [`MAR_NUM_VC*`MAR_VC_DEPTH-1:0] head_bits,
    input logic [`MAR_NUM_VC*`MAR_VC_DEPTH-1:0] tail_bits,

    input logic [           `MAR_NUM_VC-1:0] vca_grant,
    input logic [           `MAR_NUM_VC-1:0] sa_request,
    input logic [`MAR_NUM_VC*`MAR_PORTS-1:0] sa_port,
    input logic [           `MAR_NUM_VC-1:0] sa_lane
);

  localparam int DEPTH = `MAR_VC_DEPTH;

  // Recount the flits of the front packet, up to its first buffered tail
  function automatic int front_packet(logic [DEPTH-1:0] tails, int front, int count);
    for (int d = 0; d < count; d++) if (tails[(front+d)%DEPTH]) return d + 1;
    return count;
  endfunction

  // Check one read per cycle, never of the row being written
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sa_grant));
  a_read_not_written_row :
  assert property (@(posedge clk) disable iff (!rst_n) s_flit_valid && grant_any |-> write_row != read_row);

  genvar v;
  generate
    for (v = 0; v < `MAR_NUM_VC; v = v + 1) begin : g_vc
      // Check reads of held flits and writes into free slots only
      a_read_held :
      assert property (@(posedge clk) disable iff (!rst_n) sa_grant[v] |-> vc_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] != 0);
      a_write_free :
      assert property (@(posedge clk) disable iff (!rst_n) s_flit_valid && (s_flit_vc == v) |-> vc_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W] < `MAR_VC_DEPTH);

      // Check packet state against the buffer
      wire [`MAR_CREDIT_W-1:0] count = vc_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W];
      wire [`MAR_SLOT_W-1:0] front = read_pointer[v];
      wire [`MAR_SLOT_W-1:0] last = (write_pointer[v] == 0) ? `MAR_SLOT_W'(DEPTH - 1) : write_pointer[v] - 1'b1;

      a_idle_empty :
      assert property (@(posedge clk) disable iff (!rst_n) !vc_routing[v] && !vc_active[v] |-> count == 0);
      a_routing_head :
      assert property (@(posedge clk) disable iff (!rst_n) vc_routing[v] |-> count != 0 && front_head[v]);
      a_pointers :
      assert property (@(posedge clk) disable iff (!rst_n)
        count <= DEPTH && read_pointer[v] < DEPTH && write_pointer[v] == (int'(read_pointer[v]) + int'(count)) % DEPTH);
      a_front_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(front_count[v*`MAR_CREDIT_W+:`MAR_CREDIT_W]) == front_packet(
          tail_bits[v*DEPTH+:DEPTH], int'(front), int'(count)
      ));
      a_front_flit :
      assert property (@(posedge clk) disable iff (!rst_n)
        count != 0 |-> front_head[v] == head_bits[v*DEPTH+front] && front_tail[v] == tail_bits[v*DEPTH+front]);

      // Check that waiting requests and heads stay up until their grants
      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        vc_active[v] && sa_request[v] && !sa_grant[v] |=> vc_active[v] && sa_request[v]
          && $stable(sa_port[v*`MAR_PORTS+:`MAR_PORTS]) && $stable(sa_lane[v]));
      a_routing_held :
      assert property (@(posedge clk) disable iff (!rst_n) vc_routing[v] && !vca_grant[v] |=> vc_routing[v]);

      // Check that a head follows every buffered tail and only a tail
      for (genvar slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
        wire occupied = (slot - int'(front) + DEPTH) % DEPTH < int'(count);

        a_head_after_tail :
        assert property (@(posedge clk) disable iff (!rst_n)
          occupied && (slot != last) |-> head_bits[v*DEPTH+(slot+1)%DEPTH] == tail_bits[v*DEPTH+slot]);
      end
    end
  endgenerate

endmodule

bind mar_rt_in mar_rt_in_checker u_in_checker (
    .*,
    .head_bits({
      g_vc[3].head_bits_reg, g_vc[2].head_bits_reg, g_vc[1].head_bits_reg, g_vc[0].head_bits_reg
    }),
    .tail_bits({
      g_vc[3].tail_bits_reg, g_vc[2].tail_bits_reg, g_vc[1].tail_bits_reg, g_vc[0].tail_bits_reg
    })
);
