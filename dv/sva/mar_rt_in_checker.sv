// Router input port checker

`include "mar_defs.vh"

module mar_rt_in_checker (
    input logic clk,
    input logic rst_n,

    input logic                                 s_flit_valid,
    input logic [                `MAR_VC_W-1:0] s_flit_vc,
    input logic [              `MAR_NUM_VC-1:0] sa_grant,
    input logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] vc_count,
    input logic                                 grant_any,
    input logic [  `MAR_VC_W+`MAR_CREDIT_W-1:0] write_row,
    input logic [  `MAR_VC_W+`MAR_CREDIT_W-1:0] read_row
);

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
    end
  endgenerate

endmodule

bind mar_rt_in mar_rt_in_checker u_in_checker (.*);
