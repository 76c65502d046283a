// Link channel between two neighbours

`include "mar_defs.vh"

module mar_link_channel (
    input  wire [`MAR_FWD_W-1:0] s_link_word,
    output wire [`MAR_REV_W-1:0] s_link_reverse,
    output wire [`MAR_FWD_W-1:0] m_link_word,
    input  wire [`MAR_REV_W-1:0] m_link_reverse
);

  // Join the words of the two neighbours
  assign m_link_word = s_link_word;
  assign s_link_reverse = m_link_reverse;

endmodule
