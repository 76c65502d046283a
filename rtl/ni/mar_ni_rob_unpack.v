// Reorder buffer read-out

`include "mar_defs.vh"

module mar_ni_rob_unpack #(
    parameter WINDOW_W = $clog2(`MAR_PKT_BYTES)
) (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,
    input wire pkt_valid,
    output wire pkt_ready,
    input wire [`MAR_ROB_SLOT_W-1:0] pkt_handle,
    input wire [`MAR_PKT_FLITS*`MAR_ROB_SLOT_W-1:0] pkt_list,
    input wire [`MAR_FLITS_W-1:0] pkt_slots,
    input wire [WINDOW_W-1:0] pkt_addr,
    input wire [`MAR_LEN_W-1:0] pkt_len,
    input wire [`MAR_SIZE_W-1:0] pkt_size,
    input wire pkt_fixed,
    input wire pkt_last,
    input wire [`MAR_AXI_ID_W-1:0] pkt_id,
    input wire [`MAR_OST_W-1:0] pkt_entry,
    input wire [`MAR_RESP_W-1:0] pkt_resp,
    output wire ram_read_valid,
    output wire [`MAR_ROB_SLOT_W-1:0] ram_read_slot,
    output wire [1:0] return_valid,
    output wire [`MAR_ROB_SLOT_W-1:0] return_slot0,
    output wire [`MAR_ROB_SLOT_W-1:0] return_slot1,
    input wire [`MAR_DATA_W-1:0] bank0_rdata,
    input wire [`MAR_DATA_W-1:0] bank1_rdata,
    output wire done_valid,
    output wire [`MAR_ROB_SLOT_W-1:0] done_handle,
    output wire release_valid,
    output wire [`MAR_OST_W-1:0] release_entry,
    output wire [`MAR_AXI_ID_W-1:0] s_axi_rid,
    output wire [`MAR_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [`MAR_RESP_W-1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready
);

  localparam WORD_W = 3;
  localparam WORD_LSB = 5;
  localparam HALF_BIT = 4;
  localparam R_DEPTH = 4;
  localparam R_COUNT_W = 3;
  localparam SLOT_W = `MAR_ROB_SLOT_W;
  localparam LIST_W = `MAR_PKT_FLITS * SLOT_W;
  localparam R_W = `MAR_AXI_ID_W + `MAR_AXI_DATA_W + `MAR_RESP_W + 2 + `MAR_OST_W;

  // Packet being read out
  reg cur_valid_reg;
  reg [`MAR_ROB_SLOT_W-1:0] cur_handle_reg;
  reg [LIST_W-1:0] cur_list_reg;
  reg [`MAR_FLITS_W-1:0] cur_left_reg;
  reg [WINDOW_W-1:0] cur_addr_reg;
  reg [WORD_W-1:0] cur_word0_reg;
  reg [WORD_W-1:0] cur_word_reg;
  reg [`MAR_LEN_W-1:0] cur_beat_reg;
  reg [`MAR_LEN_W-1:0] cur_len_reg;
  reg [`MAR_SIZE_W-1:0] cur_size_reg;
  reg cur_fixed_reg;
  reg cur_last_reg;
  reg [`MAR_AXI_ID_W-1:0] cur_id_reg;
  reg [`MAR_OST_W-1:0] cur_entry_reg;
  reg [`MAR_RESP_W-1:0] cur_resp_reg;

  // Beat waiting for RAM data
  reg tok_valid_reg;
  reg tok_bank_reg;
  reg tok_half_reg;
  reg tok_error_reg;
  reg tok_last_reg;
  reg tok_release_reg;
  reg [`MAR_AXI_ID_W-1:0] tok_id_reg;
  reg [`MAR_OST_W-1:0] tok_entry_reg;
  reg [`MAR_RESP_W-1:0] tok_resp_reg;

  wire [R_COUNT_W-1:0] r_level;
  wire room;
  wire emit;
  wire last_beat;
  wire cur_error;
  wire [WORD_W-1:0] word;
  wire need_read;
  wire advance;
  wire return_current;
  wire [`MAR_FLITS_W-1:0] left_after;
  wire load;
  wire [`MAR_ROB_SLOT_W-1:0] cur_slot;
  wire [`MAR_ROB_SLOT_W-1:0] cur_next;
  wire [`MAR_ROB_SLOT_W-1:0] word_slot;
  wire [WINDOW_W-1:0] size_mask;
  wire [WINDOW_W-1:0] next_addr;
  wire [`MAR_DATA_W-1:0] bank_rdata;
  wire [`MAR_AXI_DATA_W-1:0] beat_data;
  wire [R_W-1:0] r_push_data;
  wire [R_W-1:0] r_head;
  wire r_valid;
  wire r_pop;
  wire r_release;
  wire [`MAR_OST_W-1:0] r_entry;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire r_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Emit one beat per cycle while the output queue has room
  assign room = ({1'b0, r_level} + {{R_COUNT_W{1'b0}}, tok_valid_reg}) < R_DEPTH;
  assign emit = cur_valid_reg && room;
  assign last_beat = cur_beat_reg == cur_len_reg;
  assign pkt_ready = !cur_valid_reg || (emit && last_beat);
  assign cur_error = cur_resp_reg[1];

  // Locate the beat in the stored words
  assign word = cur_fixed_reg ? cur_beat_reg[WORD_W-1:0] : cur_addr_reg[WINDOW_W-1:WORD_LSB] - cur_word0_reg;
  assign need_read = !cur_error && ((cur_beat_reg == {`MAR_LEN_W{1'b0}}) || cur_fixed_reg || (word != cur_word_reg));
  assign advance = emit && (word != cur_word_reg);
  assign cur_slot = cur_list_reg[SLOT_W-1:0];
  assign cur_next = cur_list_reg[2*SLOT_W-1:SLOT_W];
  assign word_slot = (word != cur_word_reg) ? cur_next : cur_slot;
  assign ram_read_valid = emit && need_read;
  assign ram_read_slot = word_slot;

  // Step the beat address
  assign size_mask = ~({WINDOW_W{1'b1}} << cur_size_reg);
  assign next_addr = (cur_addr_reg & ~size_mask) + size_mask + 1'b1;

  assign done_valid = emit && last_beat;
  assign done_handle = cur_handle_reg;

  // Give a slot back once its word has been read, none for a decode error
  assign left_after = cur_left_reg - {{(`MAR_FLITS_W - 1) {1'b0}}, return_valid[0]};
  assign return_current = done_valid && (left_after != {`MAR_FLITS_W{1'b0}});
  assign return_valid[0] = advance && (cur_left_reg != {`MAR_FLITS_W{1'b0}});
  assign return_valid[1] = return_current;
  assign return_slot0 = cur_slot;
  assign return_slot1 = word_slot;

  assign load = pkt_ready && pkt_valid;

  // Load the next packet or step the current one
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
    end else if (pkt_ready) begin
      cur_valid_reg <= pkt_valid;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cur_handle_reg <= pkt_handle;
      cur_list_reg  <= pkt_list;
      cur_left_reg  <= pkt_slots;
      cur_addr_reg  <= pkt_addr;
      cur_word0_reg <= pkt_addr[WINDOW_W-1:WORD_LSB];
      cur_word_reg  <= {WORD_W{1'b0}};
      cur_beat_reg  <= {`MAR_LEN_W{1'b0}};
      cur_len_reg   <= pkt_len;
      cur_size_reg  <= pkt_size;
      cur_fixed_reg <= pkt_fixed;
      cur_last_reg  <= pkt_last;
      cur_id_reg    <= pkt_id;
      cur_entry_reg <= pkt_entry;
      cur_resp_reg  <= pkt_resp;
    end else if (emit) begin
      cur_beat_reg <= cur_beat_reg + 1'b1;
      cur_word_reg <= word;
      cur_left_reg <= left_after;
      if (advance) begin
        cur_list_reg <= cur_list_reg >> SLOT_W;
      end
      if (!cur_fixed_reg) begin
        cur_addr_reg <= next_addr;
      end
    end
  end

  // Hold the beat for one cycle of RAM latency
  always @(posedge clk) begin
    if (!rst_n) begin
      tok_valid_reg <= 1'b0;
    end else begin
      tok_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      tok_bank_reg    <= word_slot[0];
      tok_half_reg    <= cur_addr_reg[HALF_BIT];
      tok_error_reg   <= cur_error;
      tok_last_reg    <= cur_last_reg && last_beat;
      tok_release_reg <= last_beat;
      tok_id_reg      <= cur_id_reg;
      tok_entry_reg   <= cur_entry_reg;
      tok_resp_reg    <= cur_resp_reg;
    end
  end

  // Pick the beat's lanes from the word, zero for an error packet
  assign bank_rdata = tok_bank_reg ? bank1_rdata : bank0_rdata;
  assign beat_data = tok_error_reg ? {`MAR_AXI_DATA_W{1'b0}} :
      (tok_half_reg ? bank_rdata[`MAR_DATA_W-1:`MAR_AXI_DATA_W] : bank_rdata[`MAR_AXI_DATA_W-1:0]);
  assign r_push_data = {
    tok_id_reg, beat_data, tok_resp_reg, tok_last_reg, tok_release_reg, tok_entry_reg
  };

  mar_fifo #(
      .WIDTH  (R_W),
      .DEPTH  (R_DEPTH),
      .COUNT_W(R_COUNT_W)
  ) u_r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(tok_valid_reg),
      .s_ready(r_ready),
      .s_data(r_push_data),
      .m_valid(r_valid),
      .m_ready(r_pop),
      .m_data(r_head),
      .level(r_level)
  );

  // Drive R, or drop beats while the tile is isolated
  assign s_axi_rid = r_head[R_W-1-:`MAR_AXI_ID_W];
  assign s_axi_rdata = r_head[R_W-1-`MAR_AXI_ID_W-:`MAR_AXI_DATA_W];
  assign s_axi_rresp = r_head[`MAR_OST_W+3-:`MAR_RESP_W];
  assign s_axi_rlast = r_head[`MAR_OST_W+1];
  assign r_release = r_head[`MAR_OST_W];
  assign r_entry = r_head[`MAR_OST_W-1:0];
  assign s_axi_rvalid = r_valid && !tile_isolated;
  assign r_pop = r_valid && (s_axi_rready || tile_isolated);
  assign release_valid = r_pop && r_release;
  assign release_entry = r_entry;

endmodule
