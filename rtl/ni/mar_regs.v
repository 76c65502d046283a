// APB register block

`include "mar_defs.vh"

// The mesh size is not needed here, it is kept so every NI unit takes the same parameters
/* verilator lint_off UNUSEDPARAM */
module mar_regs #(
    parameter MESH_X = 6,
    parameter MESH_Y = 6
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,
    input wire rst_ahead_n,
    input wire [`MAR_COORD_W-1:0] node_x,
    input wire [`MAR_COORD_W-1:0] node_y,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    // Accesses are word aligned and PPROT is not checked, so the low address bits and PPROT
    // are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MAR_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`MAR_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`MAR_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [`MAR_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,
    output wire [`MAR_MODE_W-1:0] cfg_mode,
    output wire [`MAR_THRESH_W-1:0] cfg_threshold,
    output wire cfg_tile_win_en,
    output wire [`MAR_ADDR_W-1:0] cfg_tile_base,
    output wire [5:0] cfg_tile_shift,
    output wire cfg_ilv_en,
    output wire [`MAR_ADDR_W-1:0] cfg_ilv_base,
    output wire [5:0] cfg_ilv_shift,
    output wire [4*`MAR_NODE_W-1:0] cfg_ilv_tiles,
    output wire [1:0] cfg_ilv_count,
    output wire [`MAR_QOS_W-1:0] cfg_qos_level,
    output wire cfg_rd_reg_en,
    output wire [7:0] cfg_rd_reg_rate,
    output wire [11:0] cfg_rd_reg_depth,
    output wire cfg_wr_reg_en,
    output wire [7:0] cfg_wr_reg_rate,
    output wire [11:0] cfg_wr_reg_depth,
    output wire cfg_pending,
    input wire ni_idle,
    input wire tile_isolated,
    input wire err_valid,
    input wire err_write,
    input wire [`MAR_RESP_W-1:0] err_resp,
    input wire [`MAR_ADDR_W-1:0] err_addr,
    input wire [`MAR_AXI_ID_W-1:0] err_id,
    input wire [`MAR_NODE_W-1:0] err_node,
    input wire inj_valid,
    input wire inj_class,
    input wire inj_head,
    input wire ej_valid,
    input wire ej_class,
    input wire ej_head,
    input wire [`MAR_DIRS-1:0] link_word_corrected,
    input wire [`MAR_DIRS-1:0] link_replay_requested,
    input wire [`MAR_DIRS-1:0] link_word_uncorrectable,
    input wire [`MAR_DIRS-1:0] link_failed,
    input wire [`MAR_DIRS-1:0] link_fail_event,
    // The error log holds no sequence number, so the expected SEQ of each input is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MAR_DIRS*`MAR_LINK_SEQ_W-1:0] link_expected_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MAR_DIRS-1:0] link_inject_done,
    input wire [`MAR_DIRS-1:0] link_reverse_uncorrectable,
    output wire [`MAR_LINK_FAIL_W-1:0] cfg_link_fail_threshold,
    output wire [`MAR_DIRS-1:0] cfg_inject_arm,
    output wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_a,
    output wire [`MAR_FWD_BIT_W-1:0] cfg_inject_bit_b,
    output wire cfg_inject_two
);

  localparam DATA_W = `MAR_APB_DATA_W;
  localparam SHIFT_W = 6;
  localparam COUNT_W = 16;
  localparam COUNTERS = 8;
  localparam TILE_SHIFT_MIN = 6'd12;
  localparam TILE_SHIFT_MAX = 6'd33;
  localparam ILV_SHIFT_MIN = 6'd14;
  localparam ILV_SHIFT_MAX = 6'd39;
  localparam ILV_COUNT_BAD = 2'd3;
  localparam MODE_BAD = 2'd3;
  localparam DIR_W = 2;
  localparam LINK_COUNT_W = `MAR_LINK_COUNT_W;
  localparam BIT_W = `MAR_FWD_BIT_W;
  localparam [BIT_W-1:0] BIT_LAST = `MAR_FWD_W - 1;
  localparam [BIT_W-1:0] BIT_NONE = {BIT_W{1'b1}};
  localparam EVENT_COUNT_W = 4;

  // Field positions
  localparam CTRL_TILE_WIN_EN = 4;
  localparam CTRL_ILV_EN = 5;
  localparam REGULATOR_EN = 0;
  localparam ERR_VALID = 0;
  localparam ERR_WRITE = 3;
  localparam ERR_TYPE_LSB = 4;
  localparam ERR_LINK_FAIL = 6;
  localparam INFO_DIR_LSB = 16;
  localparam IRQ_ERR = 0;
  localparam IRQ_LINK = 1;
  localparam INJECT_ARM = 0;
  localparam INJECT_EN_A = 1;
  localparam INJECT_EN_B = 2;
  localparam INJECT_DIR_LSB = 4;
  localparam INJECT_BIT_A_LSB = 8;
  localparam INJECT_BIT_B_LSB = 20;
  localparam ILV_TILES_MASK = 32'hFF3F_3F3F;

  // Reset values
  localparam RESET_MODE = `MAR_MODE_DP;
  localparam RESET_THRESH = `MAR_THRESH_RESET;
  localparam RESET_TILE_SHIFT = 6'd28;
  localparam RESET_ILV_BASE_HI = 8'h80;
  localparam RESET_ILV_SHIFT = 6'd32;
  localparam [31:0] RESET_ILV_TILES = 32'h8000_0000 | (32'd35 << 24) | (32'd30 << 16) | (32'd5 << 8);
  localparam RESET_QOS_LEVEL = 4'd8;
  localparam RESET_RATE = 8'h40;
  localparam RESET_DEPTH = 12'd64;

  // Counter slots
  localparam CNT_INJ_FLITS = 0;
  localparam CNT_EJ_FLITS = 2;
  localparam CNT_INJ_PKTS = 4;
  localparam CNT_EJ_PKTS = 6;

  wire access;
  wire write;
  wire [DATA_W-1:0] byte_mask;
  wire [`MAR_APB_ADDR_W-1:0] offset;
  reg [`MAR_APB_ADDR_W-1:0] read_offset_reg;

  // Configuration seen by software (pending values included)
  reg [`MAR_MODE_W-1:0] mode_reg;
  reg tile_win_en_reg;
  reg ilv_en_reg;
  reg [31:0] tile_base_lo_reg;
  reg [7:0] tile_base_hi_reg;
  reg [SHIFT_W-1:0] tile_shift_reg;
  reg [31:0] ilv_base_lo_reg;
  reg [7:0] ilv_base_hi_reg;
  reg [SHIFT_W-1:0] ilv_shift_reg;
  reg [31:0] ilv_tiles_reg;
  reg pending_reg;

  // Configuration in use by the interface
  reg [`MAR_MODE_W-1:0] active_mode_reg;
  reg active_tile_win_en_reg;
  reg active_ilv_en_reg;
  reg [31:0] active_tile_base_lo_reg;
  reg [7:0] active_tile_base_hi_reg;
  reg [SHIFT_W-1:0] active_tile_shift_reg;
  reg [31:0] active_ilv_base_lo_reg;
  reg [7:0] active_ilv_base_hi_reg;
  reg [SHIFT_W-1:0] active_ilv_shift_reg;
  reg [4*`MAR_NODE_W+1:0] active_ilv_tiles_reg;

  // Immediate settings
  reg [`MAR_THRESH_W-1:0] thresh_reg;
  reg [`MAR_QOS_W-1:0] qos_level_reg;
  reg rd_reg_en_reg;
  reg [7:0] rd_reg_rate_reg;
  reg [11:0] rd_reg_depth_reg;
  reg wr_reg_en_reg;
  reg [7:0] wr_reg_rate_reg;
  reg [11:0] wr_reg_depth_reg;
  reg irq_err_enable_reg;
  reg irq_link_enable_reg;
  reg [`MAR_LINK_FAIL_W-1:0] fail_thresh_reg;

  // Error injection
  reg inject_arm_reg;
  reg inject_late_reg;
  reg inject_en_a_reg;
  reg inject_en_b_reg;
  reg [DIR_W-1:0] inject_dir_reg;
  reg [BIT_W-1:0] inject_bit_a_reg;
  reg [BIT_W-1:0] inject_bit_b_reg;
  reg [`MAR_DIRS-1:0] inject_output_reg;
  reg [BIT_W-1:0] inject_flip_a_reg;
  wire inject_armed_next;
  wire inject_clear;

  // Error log
  reg err_logged_reg;
  reg [`MAR_RESP_W-1:0] err_resp_reg;
  reg err_write_reg;
  reg [COUNT_W-1:0] err_count_reg;
  reg [`MAR_ADDR_W-1:0] err_addr_reg;
  reg [`MAR_AXI_ID_W-1:0] err_id_reg;
  reg [`MAR_NODE_W-1:0] err_node_reg;
  reg [`MAR_ERR_TYPE_W-1:0] err_type_reg;
  reg [DIR_W-1:0] err_dir_reg;
  reg link_fail_logged_reg;

  // Link events from the router, one stage in
  reg [`MAR_DIRS-1:0] word_corrected_reg;
  reg [`MAR_DIRS-1:0] replay_requested_reg;
  reg [`MAR_DIRS-1:0] word_uncorrectable_reg;
  reg [`MAR_DIRS-1:0] link_failed_reg;
  reg [`MAR_DIRS-1:0] fail_event_reg;
  reg [`MAR_DIRS-1:0] reverse_uncorrectable_reg;

  // Link events sorted for the log, two stages in
  reg link_event_reg;
  reg [EVENT_COUNT_W-1:0] link_event_count_reg;
  reg [`MAR_ERR_TYPE_W-1:0] link_event_type_reg;
  reg [DIR_W-1:0] link_event_dir_reg;
  reg link_fail_event_reg;
  reg [`MAR_ERR_TYPE_W-1:0] link_event_type;
  reg [DIR_W-1:0] link_event_dir;
  reg [EVENT_COUNT_W-1:0] link_event_count;
  integer event_dir;

  // Log update
  wire log_event;
  wire [EVENT_COUNT_W-1:0] log_event_count;
  wire log_capture;
  wire [COUNT_W:0] log_count_sum;

  // Traffic counters
  reg [DATA_W-1:0] counter_reg[0:COUNTERS-1];
  reg [LINK_COUNT_W-1:0] corrected_count_reg[0:`MAR_DIRS-1];
  reg [LINK_COUNT_W-1:0] requests_count_reg[0:`MAR_DIRS-1];

  // Merged write data per register, full words of which only the field bits are stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] ctrl_value;
  wire [DATA_W-1:0] thresh_value;
  wire [DATA_W-1:0] tile_base_lo_value;
  wire [DATA_W-1:0] tile_base_hi_value;
  wire [DATA_W-1:0] tile_shift_value;
  wire [DATA_W-1:0] ilv_base_lo_value;
  wire [DATA_W-1:0] ilv_base_hi_value;
  wire [DATA_W-1:0] ilv_shift_value;
  wire [DATA_W-1:0] ilv_tiles_value;
  wire [DATA_W-1:0] qos_value;
  wire [DATA_W-1:0] rd_regulator_value;
  wire [DATA_W-1:0] wr_regulator_value;
  wire [DATA_W-1:0] irq_enable_value;
  wire [DATA_W-1:0] link_ctrl_value;
  wire [DATA_W-1:0] link_inject_value;
  wire [DATA_W-1:0] link_inject_judged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read views
  wire [DATA_W-1:0] ctrl_view;
  wire [DATA_W-1:0] thresh_view;
  wire [DATA_W-1:0] tile_shift_view;
  wire [DATA_W-1:0] ilv_shift_view;
  wire [DATA_W-1:0] qos_view;
  wire [DATA_W-1:0] rd_regulator_view;
  wire [DATA_W-1:0] wr_regulator_view;
  wire [DATA_W-1:0] irq_enable_view;
  wire [DATA_W-1:0] link_ctrl_view;
  wire [DATA_W-1:0] link_inject_view;

  // Decode
  reg mapped;
  reg read_only;
  reg bad_value;
  wire error;
  reg error_reg;
  reg ready_reg;
  wire accept;
  wire apply;
  wire clear_log;
  wire clear_counters;
  wire set_pending;

  // Decode the access phase
  assign access = s_apb_psel && s_apb_penable;
  assign write = access && ready_reg && s_apb_pwrite;
  assign offset = {s_apb_paddr[`MAR_APB_ADDR_W-1:2], 2'b00};
  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Build register views
  assign ctrl_view = {{(DATA_W - 6) {1'b0}}, ilv_en_reg, tile_win_en_reg, 2'b00, mode_reg};
  assign thresh_view = {{(DATA_W - `MAR_THRESH_W) {1'b0}}, thresh_reg};
  assign tile_shift_view = {{(DATA_W - SHIFT_W) {1'b0}}, tile_shift_reg};
  assign ilv_shift_view = {{(DATA_W - SHIFT_W) {1'b0}}, ilv_shift_reg};
  assign qos_view = {{(DATA_W - `MAR_QOS_W) {1'b0}}, qos_level_reg};
  assign rd_regulator_view = {
    4'b0000, rd_reg_depth_reg, rd_reg_rate_reg, 7'b0000000, rd_reg_en_reg
  };
  assign wr_regulator_view = {
    4'b0000, wr_reg_depth_reg, wr_reg_rate_reg, 7'b0000000, wr_reg_en_reg
  };
  assign irq_enable_view = {{(DATA_W - 2) {1'b0}}, irq_link_enable_reg, irq_err_enable_reg};
  assign link_ctrl_view = {{(DATA_W - `MAR_LINK_FAIL_W) {1'b0}}, fail_thresh_reg};
  assign link_inject_view = {
    3'b000,
    inject_bit_b_reg,
    3'b000,
    inject_bit_a_reg,
    2'b00,
    inject_dir_reg,
    1'b0,
    inject_en_b_reg,
    inject_en_a_reg,
    inject_arm_reg
  };

  // Merge the strobed bytes into each register
  assign ctrl_value = (ctrl_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign thresh_value = (thresh_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign tile_base_lo_value = (tile_base_lo_reg & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign tile_base_hi_value = ({24'd0, tile_base_hi_reg} & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign tile_shift_value = (tile_shift_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign ilv_base_lo_value = (ilv_base_lo_reg & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign ilv_base_hi_value = ({24'd0, ilv_base_hi_reg} & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign ilv_shift_value = (ilv_shift_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign ilv_tiles_value = (ilv_tiles_reg & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign qos_value = (qos_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign rd_regulator_value = (rd_regulator_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign wr_regulator_value = (wr_regulator_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign irq_enable_value = (irq_enable_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign link_ctrl_value = (link_ctrl_view & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign link_inject_value = (link_inject_view & ~byte_mask) | (s_apb_pwdata & byte_mask);

  // Judge LINK_INJECT in reset against its reset value of 0
  // A transfer judged in the last cycle of a reset completes in the first cycle after it, when
  // ARM and the bit fields read 0. The checks of the other registers come out the same against
  // any legal contents, so they need no such care.
  assign link_inject_judged = rst_n ? link_inject_value : (s_apb_pwdata & byte_mask);

  // Classify the offset
  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    bad_value = 1'b0;
    case (offset)
      `MAR_REG_ID, `MAR_REG_NODE, `MAR_REG_STATUS, `MAR_REG_ERR_ADDR_LO,
      `MAR_REG_ERR_ADDR_HI, `MAR_REG_ERR_INFO, `MAR_REG_INJ_FLITS_REQ,
      `MAR_REG_INJ_FLITS_RSP, `MAR_REG_EJ_FLITS_REQ, `MAR_REG_EJ_FLITS_RSP,
      `MAR_REG_INJ_PKTS_REQ, `MAR_REG_INJ_PKTS_RSP, `MAR_REG_EJ_PKTS_REQ,
      `MAR_REG_EJ_PKTS_RSP, `MAR_REG_LINK_CNT_NORTH, `MAR_REG_LINK_CNT_EAST,
      `MAR_REG_LINK_CNT_SOUTH, `MAR_REG_LINK_CNT_WEST, `MAR_REG_LINK_STATUS: begin
        read_only = 1'b1;
      end
      `MAR_REG_CTRL: begin
        bad_value = ctrl_value[`MAR_MODE_W-1:0] == MODE_BAD;
      end
      `MAR_REG_TILE_SHIFT: begin
        bad_value = (tile_shift_value[SHIFT_W-1:0] < TILE_SHIFT_MIN) ||
            (tile_shift_value[SHIFT_W-1:0] > TILE_SHIFT_MAX) ||
            (tile_shift_value[DATA_W-1:SHIFT_W] != {(DATA_W - SHIFT_W) {1'b0}});
      end
      `MAR_REG_ILV_SHIFT: begin
        bad_value = (ilv_shift_value[SHIFT_W-1:0] < ILV_SHIFT_MIN) ||
            (ilv_shift_value[SHIFT_W-1:0] > ILV_SHIFT_MAX) ||
            (ilv_shift_value[DATA_W-1:SHIFT_W] != {(DATA_W - SHIFT_W) {1'b0}});
      end
      `MAR_REG_ILV_TILES: begin
        bad_value = ilv_tiles_value[31:30] == ILV_COUNT_BAD;
      end
      `MAR_REG_LINK_CTRL: begin
        bad_value = link_ctrl_value[`MAR_LINK_FAIL_W-1:0] == {`MAR_LINK_FAIL_W{1'b0}};
      end
      `MAR_REG_LINK_INJECT: begin
        bad_value = (rst_n && inject_armed_next) ||
            (link_inject_judged[INJECT_BIT_A_LSB+:BIT_W] > BIT_LAST) ||
            (link_inject_judged[INJECT_BIT_B_LSB+:BIT_W] > BIT_LAST);
      end
      `MAR_REG_THRESH, `MAR_REG_TILE_BASE_LO, `MAR_REG_TILE_BASE_HI,
      `MAR_REG_ILV_BASE_LO, `MAR_REG_ILV_BASE_HI, `MAR_REG_QOS_CTRL,
      `MAR_REG_RD_REGULATOR, `MAR_REG_WR_REGULATOR, `MAR_REG_ERR_STATUS,
      `MAR_REG_IRQ_ENABLE, `MAR_REG_CNT_CTRL: begin
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  assign error = !mapped || (s_apb_pwrite && (read_only || bad_value));

  // Judge the transfer in every cycle of it, in reset too
  // The address, data and strobes hold still until the transfer completes, and the registers
  // that a bad value is checked against change only on an accepted write, so PSLVERR and the
  // write enable leave from a flop. A transfer that waits through a mesh reset completes in the
  // first cycle after it, so the verdict of the last reset cycle must not be held at 0.
  always @(posedge clk) begin
    if (s_apb_psel) begin
      error_reg <= error;
    end
  end

  assign accept = write && !error_reg;
  assign clear_log = accept && (offset == `MAR_REG_ERR_STATUS) && s_apb_pstrb[0] &&
      s_apb_pwdata[ERR_VALID];
  assign clear_counters = accept && (offset == `MAR_REG_CNT_CTRL) && s_apb_pstrb[0] &&
      s_apb_pwdata[0];
  assign set_pending = accept && ((offset == `MAR_REG_CTRL) ||
      (offset == `MAR_REG_TILE_BASE_LO) || (offset == `MAR_REG_TILE_BASE_HI) ||
      (offset == `MAR_REG_TILE_SHIFT) || (offset == `MAR_REG_ILV_BASE_LO) ||
      (offset == `MAR_REG_ILV_BASE_HI) || (offset == `MAR_REG_ILV_SHIFT) ||
      (offset == `MAR_REG_ILV_TILES));

  // Apply the held change once the interface is idle
  assign apply = pending_reg && ni_idle;

  // Software copy of the pending registers
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= RESET_MODE;
      tile_win_en_reg <= 1'b1;
      ilv_en_reg <= 1'b1;
      tile_base_lo_reg <= 32'd0;
      tile_base_hi_reg <= 8'd0;
      tile_shift_reg <= RESET_TILE_SHIFT;
      ilv_base_lo_reg <= 32'd0;
      ilv_base_hi_reg <= RESET_ILV_BASE_HI;
      ilv_shift_reg <= RESET_ILV_SHIFT;
      ilv_tiles_reg <= RESET_ILV_TILES;
    end else if (accept) begin
      case (offset)
        `MAR_REG_CTRL: begin
          mode_reg <= ctrl_value[`MAR_MODE_W-1:0];
          tile_win_en_reg <= ctrl_value[CTRL_TILE_WIN_EN];
          ilv_en_reg <= ctrl_value[CTRL_ILV_EN];
        end
        `MAR_REG_TILE_BASE_LO: tile_base_lo_reg <= tile_base_lo_value;
        `MAR_REG_TILE_BASE_HI: tile_base_hi_reg <= tile_base_hi_value[7:0];
        `MAR_REG_TILE_SHIFT: tile_shift_reg <= tile_shift_value[SHIFT_W-1:0];
        `MAR_REG_ILV_BASE_LO: ilv_base_lo_reg <= ilv_base_lo_value;
        `MAR_REG_ILV_BASE_HI: ilv_base_hi_reg <= ilv_base_hi_value[7:0];
        `MAR_REG_ILV_SHIFT: ilv_shift_reg <= ilv_shift_value[SHIFT_W-1:0];
        `MAR_REG_ILV_TILES: ilv_tiles_reg <= ilv_tiles_value & ILV_TILES_MASK;
        default: begin
        end
      endcase
    end
  end

  // Pending flag
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (set_pending) begin
      pending_reg <= 1'b1;
    end else if (apply) begin
      pending_reg <= 1'b0;
    end
  end

  // Copy the software view into use
  always @(posedge clk) begin
    if (!rst_n) begin
      active_mode_reg <= RESET_MODE;
      active_tile_win_en_reg <= 1'b1;
      active_ilv_en_reg <= 1'b1;
      active_tile_base_lo_reg <= 32'd0;
      active_tile_base_hi_reg <= 8'd0;
      active_tile_shift_reg <= RESET_TILE_SHIFT;
      active_ilv_base_lo_reg <= 32'd0;
      active_ilv_base_hi_reg <= RESET_ILV_BASE_HI;
      active_ilv_shift_reg <= RESET_ILV_SHIFT;
      active_ilv_tiles_reg <= {
        RESET_ILV_TILES[31:30],
        RESET_ILV_TILES[29:24],
        RESET_ILV_TILES[21:16],
        RESET_ILV_TILES[13:8],
        RESET_ILV_TILES[5:0]
      };
    end else if (apply) begin
      active_mode_reg <= mode_reg;
      active_tile_win_en_reg <= tile_win_en_reg;
      active_ilv_en_reg <= ilv_en_reg;
      active_tile_base_lo_reg <= tile_base_lo_reg;
      active_tile_base_hi_reg <= tile_base_hi_reg;
      active_tile_shift_reg <= tile_shift_reg;
      active_ilv_base_lo_reg <= ilv_base_lo_reg;
      active_ilv_base_hi_reg <= ilv_base_hi_reg;
      active_ilv_shift_reg <= ilv_shift_reg;
      active_ilv_tiles_reg <= {
        ilv_tiles_reg[31:30],
        ilv_tiles_reg[29:24],
        ilv_tiles_reg[21:16],
        ilv_tiles_reg[13:8],
        ilv_tiles_reg[5:0]
      };
    end
  end

  // Immediate settings
  always @(posedge clk) begin
    if (!rst_n) begin
      thresh_reg <= RESET_THRESH;
      qos_level_reg <= RESET_QOS_LEVEL;
      rd_reg_en_reg <= 1'b0;
      rd_reg_rate_reg <= RESET_RATE;
      rd_reg_depth_reg <= RESET_DEPTH;
      wr_reg_en_reg <= 1'b0;
      wr_reg_rate_reg <= RESET_RATE;
      wr_reg_depth_reg <= RESET_DEPTH;
      irq_err_enable_reg <= 1'b0;
      irq_link_enable_reg <= 1'b0;
      fail_thresh_reg <= `MAR_LINK_FAIL_RESET;
    end else if (accept) begin
      case (offset)
        `MAR_REG_THRESH: begin
          if (thresh_value[`MAR_THRESH_W-1:0] > `MAR_THRESH_MAX) begin
            thresh_reg <= `MAR_THRESH_MAX;
          end else begin
            thresh_reg <= thresh_value[`MAR_THRESH_W-1:0];
          end
        end
        `MAR_REG_QOS_CTRL:  qos_level_reg <= qos_value[`MAR_QOS_W-1:0];
        `MAR_REG_RD_REGULATOR: begin
          rd_reg_en_reg <= rd_regulator_value[REGULATOR_EN];
          rd_reg_rate_reg <= rd_regulator_value[15:8];
          rd_reg_depth_reg <= rd_regulator_value[27:16];
        end
        `MAR_REG_WR_REGULATOR: begin
          wr_reg_en_reg <= wr_regulator_value[REGULATOR_EN];
          wr_reg_rate_reg <= wr_regulator_value[15:8];
          wr_reg_depth_reg <= wr_regulator_value[27:16];
        end
        `MAR_REG_IRQ_ENABLE: begin
          irq_err_enable_reg  <= irq_enable_value[IRQ_ERR];
          irq_link_enable_reg <= irq_enable_value[IRQ_LINK];
        end
        `MAR_REG_LINK_CTRL: fail_thresh_reg <= link_ctrl_value[`MAR_LINK_FAIL_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Take the link events straight into flops
  // They arrive from the router late in the cycle, so nothing is done to them before this
  // stage.
  always @(posedge clk) begin
    if (!rst_n) begin
      word_corrected_reg <= {`MAR_DIRS{1'b0}};
      replay_requested_reg <= {`MAR_DIRS{1'b0}};
      word_uncorrectable_reg <= {`MAR_DIRS{1'b0}};
      link_failed_reg <= {`MAR_DIRS{1'b0}};
      fail_event_reg <= {`MAR_DIRS{1'b0}};
      reverse_uncorrectable_reg <= {`MAR_DIRS{1'b0}};
    end else begin
      word_corrected_reg <= link_word_corrected;
      replay_requested_reg <= link_replay_requested;
      word_uncorrectable_reg <= link_word_uncorrectable;
      link_failed_reg <= link_failed;
      fail_event_reg <= link_fail_event;
      reverse_uncorrectable_reg <= link_reverse_uncorrectable;
    end
  end

  // Give the first set direction, north first
  function [DIR_W-1:0] first_dir;
    input [`MAR_DIRS-1:0] events;
    integer index;
    begin
      first_dir = {DIR_W{1'b0}};
      for (index = `MAR_DIRS - 1; index >= 0; index = index - 1) begin
        if (events[index]) begin
          first_dir = index[DIR_W-1:0];
        end
      end
    end
  endfunction

  // Pick the link event the log would capture, and count them all
  always @(*) begin
    if (|fail_event_reg) begin
      link_event_type = `MAR_ERR_TYPE_LINK_FAIL;
      link_event_dir  = first_dir(fail_event_reg);
    end else if (|word_uncorrectable_reg) begin
      link_event_type = `MAR_ERR_TYPE_FWD_WORD;
      link_event_dir  = first_dir(word_uncorrectable_reg);
    end else begin
      link_event_type = `MAR_ERR_TYPE_REV_WORD;
      link_event_dir  = first_dir(reverse_uncorrectable_reg);
    end
    link_event_count = {EVENT_COUNT_W{1'b0}};
    for (event_dir = 0; event_dir < `MAR_DIRS; event_dir = event_dir + 1) begin
      link_event_count = link_event_count +
          {{(EVENT_COUNT_W - 1) {1'b0}}, fail_event_reg[event_dir]} +
          {{(EVENT_COUNT_W - 1) {1'b0}}, word_uncorrectable_reg[event_dir]} +
          {{(EVENT_COUNT_W - 1) {1'b0}}, reverse_uncorrectable_reg[event_dir]};
    end
  end

  // Register the sorted link events
  always @(posedge clk) begin
    if (!rst_n) begin
      link_event_reg <= 1'b0;
      link_event_count_reg <= {EVENT_COUNT_W{1'b0}};
      link_event_type_reg <= `MAR_ERR_TYPE_AXI;
      link_event_dir_reg <= {DIR_W{1'b0}};
      link_fail_event_reg <= 1'b0;
    end else begin
      link_event_reg <= |{fail_event_reg, word_uncorrectable_reg, reverse_uncorrectable_reg};
      link_event_count_reg <= link_event_count;
      link_event_type_reg <= link_event_type;
      link_event_dir_reg <= link_event_dir;
      link_fail_event_reg <= |fail_event_reg;
    end
  end

  // Count every error of the cycle, an AXI response ahead of the link events
  assign log_event = err_valid || link_event_reg;
  assign log_event_count = link_event_count_reg + {{(EVENT_COUNT_W - 1) {1'b0}}, err_valid};
  assign log_capture = log_event && (clear_log || !err_logged_reg);
  assign log_count_sum = {1'b0, err_count_reg} + {{(COUNT_W + 1 - EVENT_COUNT_W) {1'b0}}, log_event_count};

  // Capture the first error and count later ones
  always @(posedge clk) begin
    if (!rst_n) begin
      err_logged_reg <= 1'b0;
      err_resp_reg <= `MAR_RESP_OKAY;
      err_write_reg <= 1'b0;
      err_count_reg <= {COUNT_W{1'b0}};
      err_addr_reg <= {`MAR_ADDR_W{1'b0}};
      err_id_reg <= {`MAR_AXI_ID_W{1'b0}};
      err_node_reg <= {`MAR_NODE_W{1'b0}};
      err_type_reg <= `MAR_ERR_TYPE_AXI;
      err_dir_reg <= {DIR_W{1'b0}};
    end else if (log_capture && err_valid) begin
      err_logged_reg <= 1'b1;
      err_resp_reg <= err_resp;
      err_write_reg <= err_write;
      err_count_reg <= {{(COUNT_W - EVENT_COUNT_W) {1'b0}}, log_event_count - 1'b1};
      err_addr_reg <= err_addr;
      err_id_reg <= err_id;
      err_node_reg <= err_node;
      err_type_reg <= `MAR_ERR_TYPE_AXI;
      err_dir_reg <= {DIR_W{1'b0}};
    end else if (log_capture) begin
      err_logged_reg <= 1'b1;
      err_resp_reg <= `MAR_RESP_OKAY;
      err_write_reg <= 1'b0;
      err_count_reg <= {{(COUNT_W - EVENT_COUNT_W) {1'b0}}, log_event_count - 1'b1};
      err_addr_reg <= {`MAR_ADDR_W{1'b0}};
      err_id_reg <= {`MAR_AXI_ID_W{1'b0}};
      err_node_reg <= {`MAR_NODE_W{1'b0}};
      err_type_reg <= link_event_type_reg;
      err_dir_reg <= link_event_dir_reg;
    end else if (clear_log) begin
      err_logged_reg <= 1'b0;
      err_resp_reg <= `MAR_RESP_OKAY;
      err_write_reg <= 1'b0;
      err_count_reg <= {COUNT_W{1'b0}};
      err_addr_reg <= {`MAR_ADDR_W{1'b0}};
      err_id_reg <= {`MAR_AXI_ID_W{1'b0}};
      err_node_reg <= {`MAR_NODE_W{1'b0}};
      err_type_reg <= `MAR_ERR_TYPE_AXI;
      err_dir_reg <= {DIR_W{1'b0}};
    end else if (log_event) begin
      if (log_count_sum[COUNT_W]) begin
        err_count_reg <= {COUNT_W{1'b1}};
      end else begin
        err_count_reg <= log_count_sum[COUNT_W-1:0];
      end
    end
  end

  // Flag every link failure until the log is cleared
  always @(posedge clk) begin
    if (!rst_n) begin
      link_fail_logged_reg <= 1'b0;
    end else if (link_fail_event_reg) begin
      link_fail_logged_reg <= 1'b1;
    end else if (clear_log) begin
      link_fail_logged_reg <= 1'b0;
    end
  end

  // Count corrected words and replay requests per input, saturating
  genvar dir;
  generate
    for (dir = 0; dir < `MAR_DIRS; dir = dir + 1) begin : g_link_count
      always @(posedge clk) begin
        if (!rst_n || clear_counters) begin
          corrected_count_reg[dir] <= {LINK_COUNT_W{1'b0}};
        end else if (word_corrected_reg[dir] && (corrected_count_reg[dir] != {LINK_COUNT_W{1'b1}})) begin
          corrected_count_reg[dir] <= corrected_count_reg[dir] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear_counters) begin
          requests_count_reg[dir] <= {LINK_COUNT_W{1'b0}};
        end else if (replay_requested_reg[dir] && (requests_count_reg[dir] != {LINK_COUNT_W{1'b1}})) begin
          requests_count_reg[dir] <= requests_count_reg[dir] + 1'b1;
        end
      end
    end
  endgenerate

  // Arm one injection for two cycles
  // Clear ARM after its second cycle even without the done pulse, which comes in that same cycle,
  // so that ARM reads 0 from t + 3 on any output. A write is judged by ARM as it will read in its
  // access phase, because ARM changes without a write.
  assign inject_clear = inject_late_reg || |(link_inject_done & cfg_inject_arm);
  assign inject_armed_next = inject_arm_reg && !inject_late_reg;

  // Keep the armed output in a flop of its own beside ARM
  // It leaves the block toward the router's link sender within the send budget, so the
  // direction is decoded as the write is taken. The first flip is kept the same way below.
  always @(posedge clk) begin
    if (!rst_n) begin
      inject_arm_reg    <= 1'b0;
      inject_late_reg   <= 1'b0;
      inject_output_reg <= {`MAR_DIRS{1'b0}};
    end else if (accept && (offset == `MAR_REG_LINK_INJECT)) begin
      inject_arm_reg    <= link_inject_value[INJECT_ARM];
      inject_late_reg   <= 1'b0;
      inject_output_reg <= link_inject_value[INJECT_ARM] ?
          (`MAR_DIRS'd1 << link_inject_value[INJECT_DIR_LSB+:DIR_W]) : {`MAR_DIRS{1'b0}};
    end else if (inject_arm_reg && inject_clear) begin
      inject_arm_reg    <= 1'b0;
      inject_late_reg   <= 1'b0;
      inject_output_reg <= {`MAR_DIRS{1'b0}};
    end else if (inject_arm_reg) begin
      inject_late_reg <= 1'b1;
    end
  end

  // Injection fields
  always @(posedge clk) begin
    if (!rst_n) begin
      inject_en_a_reg   <= 1'b0;
      inject_en_b_reg   <= 1'b0;
      inject_dir_reg    <= {DIR_W{1'b0}};
      inject_bit_a_reg  <= {BIT_W{1'b0}};
      inject_bit_b_reg  <= {BIT_W{1'b0}};
      inject_flip_a_reg <= BIT_NONE;
    end else if (accept && (offset == `MAR_REG_LINK_INJECT)) begin
      inject_en_a_reg   <= link_inject_value[INJECT_EN_A];
      inject_en_b_reg   <= link_inject_value[INJECT_EN_B];
      inject_dir_reg    <= link_inject_value[INJECT_DIR_LSB+:DIR_W];
      inject_bit_a_reg  <= link_inject_value[INJECT_BIT_A_LSB+:BIT_W];
      inject_bit_b_reg  <= link_inject_value[INJECT_BIT_B_LSB+:BIT_W];
      inject_flip_a_reg <= link_inject_value[INJECT_EN_A] ?
          link_inject_value[INJECT_BIT_A_LSB+:BIT_W] : BIT_NONE;
    end
  end

  // Count flits and heads per class
  genvar slot;
  generate
    for (slot = 0; slot < COUNTERS; slot = slot + 1) begin : g_counter
      wire hit;
      if (slot == CNT_INJ_FLITS || slot == CNT_INJ_FLITS + 1) begin : g_inj_flits
        assign hit = inj_valid && (inj_class == slot[0]);
      end else if (slot == CNT_EJ_FLITS || slot == CNT_EJ_FLITS + 1) begin : g_ej_flits
        assign hit = ej_valid && (ej_class == slot[0]);
      end else if (slot == CNT_INJ_PKTS || slot == CNT_INJ_PKTS + 1) begin : g_inj_pkts
        assign hit = inj_valid && inj_head && (inj_class == slot[0]);
      end else begin : g_ej_pkts
        assign hit = ej_valid && ej_head && (ej_class == slot[0]);
      end

      always @(posedge clk) begin
        if (!rst_n || clear_counters) begin
          counter_reg[slot] <= {DATA_W{1'b0}};
        end else if (hit) begin
          counter_reg[slot] <= counter_reg[slot] + 1'b1;
        end
      end
    end
  endgenerate

  // Capture the read offset with the verdict
  // PADDR holds still until the transfer completes, so the read mux is steered from a register
  // and PRDATA does not wait for the address decode.
  always @(posedge clk) begin
    if (s_apb_psel) begin
      read_offset_reg <= offset;
    end
  end

  // Read mux
  always @(*) begin
    s_apb_prdata = {DATA_W{1'b0}};
    if (s_apb_psel && !s_apb_pwrite) begin
      case (read_offset_reg)
        `MAR_REG_ID: s_apb_prdata = `MAR_ID_VALUE;
        `MAR_REG_NODE: begin
          s_apb_prdata = {{(DATA_W - 8 - `MAR_COORD_W) {1'b0}}, node_y, 5'b00000, node_x};
        end
        `MAR_REG_CTRL: s_apb_prdata = ctrl_view;
        `MAR_REG_STATUS: s_apb_prdata = {29'd0, tile_isolated, ni_idle, pending_reg};
        `MAR_REG_THRESH: s_apb_prdata = thresh_view;
        `MAR_REG_TILE_BASE_LO: s_apb_prdata = tile_base_lo_reg;
        `MAR_REG_TILE_BASE_HI: s_apb_prdata = {24'd0, tile_base_hi_reg};
        `MAR_REG_TILE_SHIFT: s_apb_prdata = tile_shift_view;
        `MAR_REG_ILV_BASE_LO: s_apb_prdata = ilv_base_lo_reg;
        `MAR_REG_ILV_BASE_HI: s_apb_prdata = {24'd0, ilv_base_hi_reg};
        `MAR_REG_ILV_SHIFT: s_apb_prdata = ilv_shift_view;
        `MAR_REG_ILV_TILES: s_apb_prdata = ilv_tiles_reg;
        `MAR_REG_QOS_CTRL: s_apb_prdata = qos_view;
        `MAR_REG_RD_REGULATOR: s_apb_prdata = rd_regulator_view;
        `MAR_REG_WR_REGULATOR: s_apb_prdata = wr_regulator_view;
        `MAR_REG_ERR_STATUS: begin
          s_apb_prdata = {DATA_W{1'b0}};
          s_apb_prdata[DATA_W-1:DATA_W-COUNT_W] = err_count_reg;
          s_apb_prdata[ERR_LINK_FAIL] = link_fail_logged_reg;
          s_apb_prdata[ERR_TYPE_LSB+:`MAR_ERR_TYPE_W] = err_type_reg;
          s_apb_prdata[ERR_WRITE] = err_write_reg;
          s_apb_prdata[ERR_WRITE-1:ERR_VALID+1] = err_resp_reg;
          s_apb_prdata[ERR_VALID] = err_logged_reg;
        end
        `MAR_REG_ERR_ADDR_LO: s_apb_prdata = err_addr_reg[31:0];
        `MAR_REG_ERR_ADDR_HI: s_apb_prdata = {24'd0, err_addr_reg[`MAR_ADDR_W-1:32]};
        `MAR_REG_ERR_INFO: begin
          s_apb_prdata = {DATA_W{1'b0}};
          s_apb_prdata[INFO_DIR_LSB+:DIR_W] = err_dir_reg;
          s_apb_prdata[`MAR_NODE_W+`MAR_AXI_ID_W-1:0] = {err_node_reg, err_id_reg};
        end
        `MAR_REG_IRQ_ENABLE: s_apb_prdata = irq_enable_view;
        `MAR_REG_INJ_FLITS_REQ: s_apb_prdata = counter_reg[CNT_INJ_FLITS];
        `MAR_REG_INJ_FLITS_RSP: s_apb_prdata = counter_reg[CNT_INJ_FLITS+1];
        `MAR_REG_EJ_FLITS_REQ: s_apb_prdata = counter_reg[CNT_EJ_FLITS];
        `MAR_REG_EJ_FLITS_RSP: s_apb_prdata = counter_reg[CNT_EJ_FLITS+1];
        `MAR_REG_INJ_PKTS_REQ: s_apb_prdata = counter_reg[CNT_INJ_PKTS];
        `MAR_REG_INJ_PKTS_RSP: s_apb_prdata = counter_reg[CNT_INJ_PKTS+1];
        `MAR_REG_EJ_PKTS_REQ: s_apb_prdata = counter_reg[CNT_EJ_PKTS];
        `MAR_REG_EJ_PKTS_RSP: s_apb_prdata = counter_reg[CNT_EJ_PKTS+1];
        `MAR_REG_LINK_CNT_NORTH: begin
          s_apb_prdata = {requests_count_reg[`MAR_DIR_NORTH], corrected_count_reg[`MAR_DIR_NORTH]};
        end
        `MAR_REG_LINK_CNT_EAST: begin
          s_apb_prdata = {requests_count_reg[`MAR_DIR_EAST], corrected_count_reg[`MAR_DIR_EAST]};
        end
        `MAR_REG_LINK_CNT_SOUTH: begin
          s_apb_prdata = {requests_count_reg[`MAR_DIR_SOUTH], corrected_count_reg[`MAR_DIR_SOUTH]};
        end
        `MAR_REG_LINK_CNT_WEST: begin
          s_apb_prdata = {requests_count_reg[`MAR_DIR_WEST], corrected_count_reg[`MAR_DIR_WEST]};
        end
        `MAR_REG_LINK_STATUS: begin
          s_apb_prdata = {{(DATA_W - `MAR_DIRS) {1'b0}}, link_failed_reg};
        end
        `MAR_REG_LINK_CTRL: s_apb_prdata = link_ctrl_view;
        `MAR_REG_LINK_INJECT: s_apb_prdata = link_inject_view;
        default: s_apb_prdata = {DATA_W{1'b0}};
      endcase
    end
  end

  // Copy the last stage of the mesh reset synchronizer
  // PREADY leaves a flop that takes rst_ahead_n on the edge where the synchronizer's last
  // stage does. It equals rst_n in every cycle, and no transfer completes while the block is
  // in reset. The flop has no reset, because one would hold PREADY at 0 through the first
  // cycle after a mesh reset.
  always @(posedge clk) begin
    ready_reg <= rst_ahead_n;
  end

  // Responses
  assign s_apb_pready = ready_reg;
  assign s_apb_pslverr = access && ready_reg && error_reg;
  assign irq = (err_logged_reg && irq_err_enable_reg) ||
      (link_fail_logged_reg && irq_link_enable_reg);

  // Configuration outputs
  assign cfg_mode = active_mode_reg;
  assign cfg_threshold = thresh_reg;
  assign cfg_tile_win_en = active_tile_win_en_reg;
  assign cfg_tile_base = {active_tile_base_hi_reg, active_tile_base_lo_reg};
  assign cfg_tile_shift = active_tile_shift_reg;
  assign cfg_ilv_en = active_ilv_en_reg;
  assign cfg_ilv_base = {active_ilv_base_hi_reg, active_ilv_base_lo_reg};
  assign cfg_ilv_shift = active_ilv_shift_reg;
  assign cfg_ilv_tiles = active_ilv_tiles_reg[4*`MAR_NODE_W-1:0];
  assign cfg_ilv_count = active_ilv_tiles_reg[4*`MAR_NODE_W+1:4*`MAR_NODE_W];
  assign cfg_qos_level = qos_level_reg;
  assign cfg_rd_reg_en = rd_reg_en_reg;
  assign cfg_rd_reg_rate = rd_reg_rate_reg;
  assign cfg_rd_reg_depth = rd_reg_depth_reg;
  assign cfg_wr_reg_en = wr_reg_en_reg;
  assign cfg_wr_reg_rate = wr_reg_rate_reg;
  assign cfg_wr_reg_depth = wr_reg_depth_reg;
  assign cfg_pending = pending_reg;
  assign cfg_link_fail_threshold = fail_thresh_reg;
  assign cfg_inject_bit_a = inject_flip_a_reg;
  assign cfg_inject_bit_b = inject_bit_b_reg;
  assign cfg_inject_two = inject_en_b_reg;
  assign cfg_inject_arm = inject_output_reg;

endmodule
