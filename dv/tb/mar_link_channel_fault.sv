// Corrupting link channel for the mesh testbench

`include "mar_defs.vh"

module mar_link_channel (
    input  wire [`MAR_FWD_W-1:0] s_link_word,
    output wire [`MAR_REV_W-1:0] s_link_reverse,
    output wire [`MAR_FWD_W-1:0] m_link_word,
    input  wire [`MAR_REV_W-1:0] m_link_reverse
);
  import mar_tb_pkg::*;

  int link = -1;
  logic [`MAR_FWD_W-1:0] forward_flips = '0;
  logic [`MAR_REV_W-1:0] reverse_flips = '0;

  assign m_link_word = s_link_word ^ forward_flips;
  assign s_link_reverse = m_link_reverse ^ reverse_flips;

  initial link = mar_link_fault::attach($sformatf("%m"));

  // Record the flips of the ending cycle, then draw the next ones. The mesh reset is read
  // behind its synchronizer, as the link units see it.
  always @(posedge mar_tb_top.mesh_clk) begin
    mar_link_fault::note(link, forward_flips, reverse_flips, s_link_word[`MAR_FWD_VALID], mar_tb_top.u_mesh.rst_n);
    if (link >= 0 && mar_tb_top.u_mesh.rst_n === 1'b1) begin
      forward_flips <= mar_link_fault::next_forward(link);
      reverse_flips <= mar_link_fault::next_reverse(link);
    end else begin
      forward_flips <= '0;
      reverse_flips <= '0;
    end
  end

endmodule
