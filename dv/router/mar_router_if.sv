// Router test links

`include "mar_defs.vh"

interface mar_router_if (
    input logic clk
);
  logic rst_n;
  logic [`MAR_COORD_W-1:0] node_x;
  logic [`MAR_COORD_W-1:0] node_y;
  logic [`MAR_THRESH_W-1:0] cfg_threshold;

  // Input links and their credit wires
  logic s_flit_valid[`MAR_PORTS];
  logic [`MAR_VC_W-1:0] s_flit_vc[`MAR_PORTS];
  logic s_flit_head[`MAR_PORTS];
  logic s_flit_tail[`MAR_PORTS];
  logic [`MAR_FLIT_W-1:0] s_flit_data[`MAR_PORTS];
  logic [`MAR_NUM_VC*`MAR_CREDIT_W-1:0] s_credit_return[`MAR_PORTS];
  logic s_link_ready[`MAR_PORTS];
  logic [`MAR_CONG_W-1:0] s_congestion[`MAR_PORTS];
  logic s_reverse_uncorrectable[`MAR_PORTS];

  // Output links and their credit wires
  logic m_flit_valid[`MAR_PORTS];
  logic [`MAR_VC_W-1:0] m_flit_vc[`MAR_PORTS];
  logic m_flit_head[`MAR_PORTS];
  logic m_flit_tail[`MAR_PORTS];
  logic [`MAR_FLIT_W-1:0] m_flit_data[`MAR_PORTS];
  logic m_credit_valid[`MAR_PORTS];
  logic [`MAR_VC_W-1:0] m_credit_vc[`MAR_PORTS];
  logic [`MAR_CONG_W-1:0] m_congestion[`MAR_PORTS];
  logic m_word_corrected[`MAR_PORTS];
  logic m_replay_requested[`MAR_PORTS];
  logic m_word_uncorrectable[`MAR_PORTS];

  // Link events of the router under test, per mesh direction
  logic [`MAR_DIRS-1:0] word_corrected;
  logic [`MAR_DIRS-1:0] replay_requested;
  logic [`MAR_DIRS-1:0] word_uncorrectable;
  logic [`MAR_DIRS-1:0] link_failed;
  logic [`MAR_DIRS-1:0] reverse_uncorrectable;

  // Age key unit checked on its own
  logic [`MAR_CYCLE_W-1:0] key_mesh_time;
  logic [`MAR_TIME_W-1:0] key_packet_time;
  logic key_prio;
  logic [4:0] key_value;
endinterface
