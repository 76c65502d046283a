// Response side and reorder buffer

`include "mar_defs.vh"

module mar_ni_rob #(
    parameter WINDOW_W = $clog2(`MAR_PKT_BYTES)
) (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,
    input wire s_flit_valid,
    input wire s_flit_lane,
    input wire s_flit_head,
    input wire s_flit_tail,
    input wire [`MAR_FLIT_W-1:0] s_flit_data,
    output wire s_credit_valid,
    output wire s_credit_lane,
    output wire [`MAR_AXI_ID_W-1:0] s_axi_bid,
    output wire [`MAR_RESP_W-1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    output wire [`MAR_AXI_ID_W-1:0] s_axi_rid,
    output wire [`MAR_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [`MAR_RESP_W-1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    input wire rd_issue_valid,
    input wire [`MAR_FLITS_W-1:0] rd_issue_slots,
    input wire [`MAR_RID_W-1:0] rd_issue_rid,
    input wire [`MAR_AXI_ID_W-1:0] rd_issue_id,
    input wire [`MAR_OST_W-1:0] rd_issue_entry,
    input wire [WINDOW_W-1:0] rd_issue_addr,
    input wire [`MAR_LEN_W-1:0] rd_issue_len,
    input wire [`MAR_SIZE_W-1:0] rd_issue_size,
    input wire rd_issue_fixed,
    input wire rd_issue_last,
    input wire [`MAR_FLITS_W-1:0] rd_want_slots,
    output wire [`MAR_FLITS_W-1:0] rob_slot_run,
    output wire rob_handle_ready,
    output wire [`MAR_ROB_SLOT_W-1:0] rob_next_handle,
    output wire rsp_land_valid,
    output wire rsp_land_write,
    output wire [`MAR_OST_W-1:0] rsp_land_entry,
    output wire [`MAR_RESP_W-1:0] rsp_land_resp,
    output wire rd_release_valid,
    output wire [`MAR_OST_W-1:0] rd_release_entry,
    input wire s_b_valid,
    input wire [`MAR_AXI_ID_W-1:0] s_b_id,
    input wire [`MAR_RESP_W-1:0] s_b_resp,
    output wire s_b_ready
);

  localparam SLOT_W = `MAR_ROB_SLOT_W;
  localparam TAG_SLOT_LSB = `MAR_OST_W;
  localparam TAG_W = `MAR_TAG_W;
  localparam META_W = 4 + TAG_W + `MAR_RESP_W;
  localparam DEPTH = `MAR_VC_DEPTH;
  localparam ROW_W = 5;
  localparam LIST_W = `MAR_PKT_FLITS * SLOT_W;
  localparam DESC_W = LIST_W + `MAR_FLITS_W + WINDOW_W + `MAR_LEN_W + `MAR_SIZE_W + 2 + `MAR_AXI_ID_W + `MAR_OST_W;

  // Ejection buffers, flags and reorder fields in flops and data words in a register file
  reg [META_W-1:0] meta_reg[0:2*DEPTH-1];
  reg [`MAR_SLOT_W-1:0] write_ptr_reg[0:1];
  reg [`MAR_SLOT_W-1:0] read_ptr_reg[0:1];
  reg [`MAR_CREDIT_W-1:0] level_reg[0:1];
  // Only the reorder tag and response of the strobe field are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_STRB_W-1:0] s_strobe;
  /* verilator lint_on UNUSEDSIGNAL */
  wire s_header;
  wire [META_W-1:0] push_meta;
  wire [1:0] eject_push;
  wire [1:0] eject_valid;
  wire [1:0] eject_ready;
  wire [1:0] eject_pop;
  wire [META_W-1:0] eject_meta0;
  wire [META_W-1:0] eject_meta1;
  wire [`MAR_DATA_W-1:0] eject_word;

  // Lane context of the read packet being received
  reg [`MAR_ROB_SLOT_W-1:0] lane_handle_reg[0:1];
  reg [LIST_W-1:0] lane_list_reg[0:1];
  reg [1:0] lane_fresh_reg;
  reg [1:0] lane_fresh_pair_reg;
  reg [`MAR_OST_W-1:0] lane_entry_reg[0:1];
  reg [`MAR_RESP_W-1:0] lane_resp_reg[0:1];
  reg [1:0] lane_second_reg;
  reg [`MAR_DATA_W-1:0] hold_word_reg[0:1];
  reg hold_load_reg;
  reg hold_lane_reg;
  reg last_lane_reg;

  // Data flit popped in the cycle before, waiting for its bank
  reg stage_valid_reg;
  reg stage_lane_reg;
  reg stage_pair_reg;
  reg stage_new_reg;
  reg stage_tail_reg;
  reg [`MAR_ROB_SLOT_W-1:0] stage_slot0_reg;
  reg [`MAR_ROB_SLOT_W-1:0] stage_slot1_reg;
  reg [`MAR_ROB_SLOT_W-1:0] stage_handle_reg;
  reg [`MAR_OST_W-1:0] stage_entry_reg;
  reg [`MAR_RESP_W-1:0] stage_resp_reg;
  reg [`MAR_DATA_W-1:0] stage_word_reg;

  // Landed packets, by handle
  reg [`MAR_ROB_SLOTS-1:0] done_reg;

  // Response code of each landed packet, by handle
  reg [`MAR_RESP_W-1:0] desc_resp_reg[0:`MAR_ROB_SLOTS-1];

  // Landing report
  reg land_valid_reg;
  reg land_write_reg;
  reg [`MAR_OST_W-1:0] land_entry_reg;
  reg [`MAR_RESP_W-1:0] land_resp_reg;

  wire [1:0] lane_head;
  wire [1:0] lane_tail;
  wire [1:0] lane_first;
  wire [1:0] eligible;
  wire [META_W-1:0] pop_meta;
  wire pop_lane;
  wire pop_valid;
  wire pop_head;
  wire pop_tail;
  wire pop_header;
  wire pop_write;
  wire pop_first;
  wire pop_second;
  wire pop_tagged;
  wire [TAG_W-1:0] pop_tag;
  wire [`MAR_RESP_W-1:0] pop_resp;
  wire [`MAR_ROB_SLOT_W-1:0] pop_handle;
  wire [LIST_W-1:0] pop_list;
  wire [LIST_W-1:0] list_pair_rest;
  wire stage_fresh;
  wire stage_stall;
  wire stage_ready;
  wire stage_go;
  wire [`MAR_DATA_W-1:0] stage_word;
  wire [`MAR_ROB_SLOT_W-1:0] stage_slot0;
  // The bank bit of the second slot is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_ROB_SLOT_W-1:0] stage_slot1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] bank_write;
  wire [`MAR_ROB_BANK_ADDR_W-1:0] bank_write_row0;
  wire [`MAR_ROB_BANK_ADDR_W-1:0] bank_write_row1;
  wire [`MAR_DATA_W-1:0] bank_wdata0;
  wire [`MAR_DATA_W-1:0] bank_wdata1;
  wire land_pop;
  wire land_stage;
  wire land_now;
  wire land_write;
  wire [`MAR_ROB_SLOT_W-1:0] land_handle;
  wire [`MAR_OST_W-1:0] land_entry;
  wire [`MAR_RESP_W-1:0] land_resp;
  wire [LIST_W-1:0] alloc_list;
  wire list_read_valid;
  wire [LIST_W-1:0] list_read;
  wire [DESC_W-1:0] desc_write;
  wire [DESC_W-1:0] desc_read;
  wire [LIST_W-1:0] desc_list;
  wire [`MAR_FLITS_W-1:0] desc_slots;
  wire [WINDOW_W-1:0] desc_addr;
  wire [`MAR_LEN_W-1:0] desc_len;
  wire [`MAR_SIZE_W-1:0] desc_size;
  wire desc_fixed;
  wire desc_last;
  wire [`MAR_AXI_ID_W-1:0] desc_id;
  wire [`MAR_OST_W-1:0] desc_entry;
  wire order_read_valid;
  wire [`MAR_ROB_SLOT_W-1:0] order_read_handle;
  wire [1:0] return_valid;
  wire [`MAR_ROB_SLOT_W-1:0] return_slot0;
  wire [`MAR_ROB_SLOT_W-1:0] return_slot1;
  wire [1:0] bank_return;
  wire [`MAR_ROB_BANK_ADDR_W-1:0] bank_return_row0;
  wire [`MAR_ROB_BANK_ADDR_W-1:0] bank_return_row1;
  wire order_valid;
  wire order_ready;
  wire [`MAR_ROB_SLOT_W-1:0] order_handle;
  wire ram_read_valid;
  wire [`MAR_ROB_SLOT_W-1:0] ram_read_slot;
  wire [`MAR_DATA_W-1:0] bank0_rdata;
  wire [`MAR_DATA_W-1:0] bank1_rdata;
  wire unpack_done_valid;
  wire [`MAR_ROB_SLOT_W-1:0] unpack_done_handle;

  // Name the register file row of a lane's slot
  function [ROW_W-1:0] eject_row;
    input row_lane;
    input [`MAR_SLOT_W-1:0] slot;
    begin
      eject_row = {{(ROW_W - 1 - `MAR_SLOT_W) {1'b0}}, row_lane, slot};
    end
  endfunction

  // Take the reorder tag and response from the header of a head, or from the strobe field
  // of any other flit, where a second flit carries them
  assign s_strobe = s_flit_data[`MAR_F_STRB];
  assign s_header = s_flit_head && s_flit_data[`MAR_RT_HEADER];
  assign push_meta = {
    s_flit_head,
    s_flit_tail,
    s_flit_data[`MAR_RT_HEADER],
    s_header && (s_flit_data[`MAR_H_TYPE] == `MAR_PKT_WR_RSP),
    s_header ? s_flit_data[`MAR_H_TAG] : s_strobe[`MAR_H_TAG],
    s_header ? s_flit_data[`MAR_H_RESP] : s_strobe[`MAR_H_RESP]
  };

  // Buffer each lane
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_eject
      wire [`MAR_SLOT_W-1:0] write_next;
      wire [`MAR_SLOT_W-1:0] read_next;

      // Step the pointers, wrapping at the depth
      assign write_next = (write_ptr_reg[lane] == DEPTH[`MAR_SLOT_W-1:0] - 1'b1) ?
          {`MAR_SLOT_W{1'b0}} : write_ptr_reg[lane] + 1'b1;
      assign read_next = (read_ptr_reg[lane] == DEPTH[`MAR_SLOT_W-1:0] - 1'b1) ?
          {`MAR_SLOT_W{1'b0}} : read_ptr_reg[lane] + 1'b1;

      assign eject_push[lane] = s_flit_valid && (s_flit_lane == lane) && eject_ready[lane];
      assign eject_valid[lane] = level_reg[lane] != {`MAR_CREDIT_W{1'b0}};
      assign eject_ready[lane] = level_reg[lane] != DEPTH[`MAR_CREDIT_W-1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          write_ptr_reg[lane] <= {`MAR_SLOT_W{1'b0}};
          read_ptr_reg[lane]  <= {`MAR_SLOT_W{1'b0}};
          level_reg[lane]     <= {`MAR_CREDIT_W{1'b0}};
        end else begin
          if (eject_push[lane]) begin
            write_ptr_reg[lane] <= write_next;
          end
          if (eject_pop[lane]) begin
            read_ptr_reg[lane] <= read_next;
          end
          if (eject_push[lane] && !eject_pop[lane]) begin
            level_reg[lane] <= level_reg[lane] + 1'b1;
          end else if (eject_pop[lane] && !eject_push[lane]) begin
            level_reg[lane] <= level_reg[lane] - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (eject_push[lane]) begin
          meta_reg[lane*DEPTH+write_ptr_reg[lane]] <= push_meta;
        end
      end
    end
  endgenerate

  assign eject_meta0 = meta_reg[{1'b0, read_ptr_reg[0]}];
  assign eject_meta1 = meta_reg[DEPTH+read_ptr_reg[1]];

  // Keep the data words by {lane, slot}, read in the cycle after the pop
  // A word is read at the earliest in the cycle after its write, so the register
  // file's old data on a read of the row being written is never seen.
  mar_ram_tp #(
      .DEPTH (1 << ROW_W),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(ROW_W)
  ) u_eject_data (
      .clk(clk),
      .write(eject_push != 2'b00),
      .write_addr(eject_row(s_flit_lane, write_ptr_reg[s_flit_lane])),
      .write_data(s_flit_data[`MAR_F_DATA]),
      .read(pop_valid),
      .read_addr(eject_row(pop_lane, read_ptr_reg[pop_lane])),
      .read_data(eject_word)
  );

  // Take heads while a data flit waits for its bank
  // A head writes no bank, so it passes a stalled data flit, except a headless first
  // flit whose hold register the stalled flit still reads, and a head-only packet in
  // the cycle the data flit lands.
  assign lane_head  = {eject_meta1[META_W-1], eject_meta0[META_W-1]};
  assign lane_tail  = {eject_meta1[META_W-2], eject_meta0[META_W-2]};
  assign lane_first = lane_head & ~{eject_meta1[META_W-3], eject_meta0[META_W-3]};

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_eligible
      assign eligible[lane] = eject_valid[lane] && (lane_head[lane] ?
          !(lane_first[lane] && !stage_ready && stage_pair_reg && (stage_lane_reg == lane)) &&
          !(lane_tail[lane] && stage_go && stage_tail_reg) : stage_ready);
    end
  endgenerate

  // Pop one flit per cycle, alternating lanes when both are ready
  assign pop_valid = eligible != 2'b00;
  assign pop_lane = (eligible == 2'b11) ? !last_lane_reg : eligible[1];
  assign eject_pop[0] = pop_valid && !pop_lane;
  assign eject_pop[1] = pop_valid && pop_lane;
  assign s_credit_valid = pop_valid;
  assign s_credit_lane = pop_lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_lane_reg <= 1'b0;
    end else if (pop_valid) begin
      last_lane_reg <= pop_lane;
    end
  end

  // Tell the flit kinds apart
  // A head without a header is the first data flit of a read response, and the next
  // flit on its lane carries the packet's reorder fields.
  assign pop_meta = pop_lane ? eject_meta1 : eject_meta0;
  assign {pop_head, pop_tail, pop_header, pop_write, pop_tag, pop_resp} = pop_meta;
  assign pop_first = pop_head && !pop_header;
  assign pop_second = !pop_head && lane_second_reg[pop_lane];
  assign pop_tagged = (pop_head && pop_header) || pop_second;
  assign pop_handle = pop_tag[TAG_W-1:TAG_SLOT_LSB];

  // Hold a headless first flit until its second arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_second_reg <= 2'b00;
    end else if (pop_valid) begin
      lane_second_reg[pop_lane] <= pop_first;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_load_reg <= 1'b0;
    end else begin
      hold_load_reg <= pop_valid && pop_first;
    end
  end

  always @(posedge clk) begin
    if (pop_valid) begin
      hold_lane_reg <= pop_lane;
    end
  end

  always @(posedge clk) begin
    if (hold_load_reg) begin
      hold_word_reg[hold_lane_reg] <= eject_word;
    end
  end

  always @(posedge clk) begin
    if (pop_valid && pop_tagged) begin
      lane_handle_reg[pop_lane] <= pop_handle;
      lane_entry_reg[pop_lane]  <= pop_tag[`MAR_OST_W-1:0];
      lane_resp_reg[pop_lane]   <= pop_resp;
    end
  end

  // Look up the packet's slot list once its tag is known
  // A read of the handle written in the same cycle would return the old row, but a
  // response never arrives in the cycle its read is issued.
  assign list_read_valid = pop_valid && ((pop_head && pop_header && !pop_tail) || pop_second);

  mar_ram_tp #(
      .DEPTH (`MAR_ROB_SLOTS),
      .WIDTH (LIST_W),
      .ADDR_W(SLOT_W)
  ) u_lane_list (
      .clk(clk),
      .write(rd_issue_valid),
      .write_addr(rob_next_handle),
      .write_data(alloc_list),
      .read(list_read_valid),
      .read_addr(pop_handle),
      .read_data(list_read)
  );

  // Mark whose list is on the read port, after a header or after a pair
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_fresh_reg <= 2'b00;
      lane_fresh_pair_reg <= 2'b00;
    end else begin
      lane_fresh_reg[0] <= list_read_valid && !pop_lane && pop_head;
      lane_fresh_reg[1] <= list_read_valid && pop_lane && pop_head;
      lane_fresh_pair_reg[0] <= list_read_valid && !pop_lane && pop_second;
      lane_fresh_pair_reg[1] <= list_read_valid && pop_lane && pop_second;
    end
  end

  // Take the slot of the lane's next data flit, from the read port in the cycle after a lookup
  assign list_pair_rest = list_read >> (2 * SLOT_W);
  assign pop_list = lane_fresh_reg[pop_lane] ? list_read :
      (lane_fresh_pair_reg[pop_lane] ? list_pair_rest : lane_list_reg[pop_lane]);

  // Step each lane's list by one slot per data flit and two after a pair
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_list
      always @(posedge clk) begin
        if (pop_valid && (pop_lane == lane) && !pop_head && !pop_second) begin
          lane_list_reg[lane] <= pop_list >> SLOT_W;
        end else if (lane_fresh_reg[lane]) begin
          lane_list_reg[lane] <= list_read;
        end else if (lane_fresh_pair_reg[lane]) begin
          lane_list_reg[lane] <= list_pair_rest;
        end
      end
    end
  endgenerate

  // Stage each data flit for one cycle, with its slot, or with the pair's slots to come
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else if (stage_ready) begin
      stage_valid_reg <= pop_valid && !pop_head;
    end
  end

  always @(posedge clk) begin
    if (stage_ready && pop_valid && !pop_head) begin
      stage_lane_reg   <= pop_lane;
      stage_pair_reg   <= pop_second;
      stage_tail_reg   <= pop_tail;
      stage_slot0_reg  <= pop_list[SLOT_W-1:0];
      stage_handle_reg <= pop_second ? pop_handle : lane_handle_reg[pop_lane];
      stage_entry_reg  <= pop_second ? pop_tag[`MAR_OST_W-1:0] : lane_entry_reg[pop_lane];
      stage_resp_reg   <= pop_second ? pop_resp : lane_resp_reg[pop_lane];
    end else if (stage_fresh) begin
      stage_slot0_reg <= list_read[SLOT_W-1:0];
      stage_slot1_reg <= list_read[2*SLOT_W-1:SLOT_W];
    end
  end

  // The word is on the data read port in the first cycle in the stage only
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_new_reg <= 1'b0;
    end else begin
      stage_new_reg <= stage_ready && pop_valid && !pop_head;
    end
  end

  always @(posedge clk) begin
    if (stage_new_reg) begin
      stage_word_reg <= eject_word;
    end
  end

  assign stage_word = stage_new_reg ? eject_word : stage_word_reg;

  // A pair's slots are on the list's read port only in its first cycle in the stage
  assign stage_fresh = stage_new_reg && stage_pair_reg;

  // Wait while the read-out uses a bank the stage must write
  assign stage_stall = stage_valid_reg && ram_read_valid &&
      (stage_pair_reg || (stage_slot0_reg[0] == ram_read_slot[0]));
  assign stage_ready = !stage_valid_reg || !stage_stall;
  assign stage_go = stage_valid_reg && !stage_stall;

  // Write the word, or the held first word and the second word, which lie in opposite banks
  assign stage_slot0 = stage_fresh ? list_read[SLOT_W-1:0] : stage_slot0_reg;
  assign stage_slot1 = stage_fresh ? list_read[2*SLOT_W-1:SLOT_W] : stage_slot1_reg;
  assign bank_write[0] = stage_go && (stage_pair_reg || !stage_slot0[0]);
  assign bank_write[1] = stage_go && (stage_pair_reg || stage_slot0[0]);
  assign bank_write_row0 = stage_slot0[0] ? stage_slot1[SLOT_W-1:1] : stage_slot0[SLOT_W-1:1];
  assign bank_write_row1 = stage_slot0[0] ? stage_slot0[SLOT_W-1:1] : stage_slot1[SLOT_W-1:1];
  assign bank_wdata0 = (stage_pair_reg && !stage_slot0[0]) ? hold_word_reg[stage_lane_reg] : stage_word;
  assign bank_wdata1 = (stage_pair_reg && stage_slot0[0]) ? hold_word_reg[stage_lane_reg] : stage_word;

  // Land a head-only packet as it pops and any other once its tail is written
  assign land_pop = pop_valid && pop_head && pop_tail;
  assign land_stage = stage_go && stage_tail_reg;
  assign land_now = land_pop || land_stage;
  assign land_write = land_pop && pop_write;
  assign land_handle = land_stage ? stage_handle_reg : pop_handle;
  assign land_entry = land_stage ? stage_entry_reg : pop_tag[`MAR_OST_W-1:0];
  assign land_resp = land_stage ? stage_resp_reg : pop_resp;

  // Report every landed packet to the request side
  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg <= 1'b0;
    end else begin
      land_valid_reg <= land_now;
    end
  end

  always @(posedge clk) begin
    if (land_now) begin
      land_write_reg <= land_write;
      land_entry_reg <= land_entry;
      land_resp_reg  <= land_resp;
    end
  end

  assign rsp_land_valid = land_valid_reg;
  assign rsp_land_write = land_write_reg;
  assign rsp_land_entry = land_entry_reg;
  assign rsp_land_resp  = land_resp_reg;

  // Store data words in two banks, even slots in bank 0
  // The unpacker takes the later beats of a word from the read data the wrapper holds.
  mar_ram_sp #(
      .DEPTH (`MAR_ROB_BANK_ROWS),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(`MAR_ROB_BANK_ADDR_W),
      .HOLD  (1)
  ) u_bank0 (
      .clk(clk),
      .ce(bank_write[0] || (ram_read_valid && !ram_read_slot[0])),
      .we(bank_write[0]),
      .addr(bank_write[0] ? bank_write_row0 : ram_read_slot[`MAR_ROB_SLOT_W-1:1]),
      .wdata(bank_wdata0),
      .rdata(bank0_rdata)
  );

  mar_ram_sp #(
      .DEPTH (`MAR_ROB_BANK_ROWS),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(`MAR_ROB_BANK_ADDR_W),
      .HOLD  (1)
  ) u_bank1 (
      .clk(clk),
      .ce(bank_write[1] || (ram_read_valid && ram_read_slot[0])),
      .we(bank_write[1]),
      .addr(bank_write[1] ? bank_write_row1 : ram_read_slot[`MAR_ROB_SLOT_W-1:1]),
      .wdata(bank_wdata1),
      .rdata(bank1_rdata)
  );

  // Reserve slots and a handle at issue, give them back once read out
  mar_ni_rob_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(rd_issue_valid),
      .issue_slots(rd_issue_slots),
      .want_slots(rd_want_slots),
      .free_valid(unpack_done_valid),
      .free_handle(unpack_done_handle),
      .return_valid(bank_return),
      .return_row0(bank_return_row0),
      .return_row1(bank_return_row1),
      .slot_run(rob_slot_run),
      .slot_list(alloc_list),
      .handle_ready(rob_handle_ready),
      .handle_next(rob_next_handle)
  );

  // Return read-out slots to their banks. Two slots returned in one cycle are
  // consecutive in their packet, so they never share a bank.
  assign bank_return[0] = (return_valid[0] && !return_slot0[0]) || (return_valid[1] && !return_slot1[0]);
  assign bank_return[1] = (return_valid[0] && return_slot0[0]) || (return_valid[1] && return_slot1[0]);
  assign bank_return_row0 = (return_valid[0] && !return_slot0[0]) ? return_slot0[SLOT_W-1:1] : return_slot1[SLOT_W-1:1];
  assign bank_return_row1 = (return_valid[0] && return_slot0[0]) ? return_slot0[SLOT_W-1:1] : return_slot1[SLOT_W-1:1];

  // Record the descriptor at issue
  assign desc_write = {
    alloc_list,
    rd_issue_slots,
    rd_issue_addr,
    rd_issue_len,
    rd_issue_size,
    rd_issue_fixed,
    rd_issue_last,
    rd_issue_id,
    rd_issue_entry
  };

  // Read it a cycle ahead of read-out, again every cycle the selection waits
  // A packet is selected only after it lands, so the read never meets the issue write of
  // its own row.
  mar_ram_tp #(
      .DEPTH (`MAR_ROB_SLOTS),
      .WIDTH (DESC_W),
      .ADDR_W(SLOT_W)
  ) u_desc (
      .clk(clk),
      .write(rd_issue_valid),
      .write_addr(rob_next_handle),
      .write_data(desc_write),
      .read(order_read_valid),
      .read_addr(order_read_handle),
      .read_data(desc_read)
  );

  assign {
    desc_list,
    desc_slots,
    desc_addr,
    desc_len,
    desc_size,
    desc_fixed,
    desc_last,
    desc_id,
    desc_entry
  } = desc_read;

  // Keep the response code in flops, as it is written when the packet lands
  always @(posedge clk) begin
    if (land_now && !land_write) begin
      desc_resp_reg[land_handle] <= land_resp;
    end
  end

  // Mark packets complete on landing
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {`MAR_ROB_SLOTS{1'b0}};
    end else begin
      if (rd_issue_valid) begin
        done_reg[rob_next_handle] <= 1'b0;
      end
      if (land_now && !land_write) begin
        done_reg[land_handle] <= 1'b1;
      end
    end
  end

  // Release order
  mar_ni_rob_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rd_issue_valid),
      .push_rid(rd_issue_rid),
      .push_slot(rob_next_handle),
      .done(done_reg),
      .m_valid(order_valid),
      .m_ready(order_ready),
      .m_slot(order_handle),
      .next_valid(order_read_valid),
      .next_slot(order_read_handle)
  );

  // Read out and unpack
  mar_ni_rob_unpack #(
      .WINDOW_W(WINDOW_W)
  ) u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(tile_isolated),
      .pkt_valid(order_valid),
      .pkt_ready(order_ready),
      .pkt_handle(order_handle),
      .pkt_list(desc_list),
      .pkt_slots(desc_slots),
      .pkt_addr(desc_addr),
      .pkt_len(desc_len),
      .pkt_size(desc_size),
      .pkt_fixed(desc_fixed),
      .pkt_last(desc_last),
      .pkt_id(desc_id),
      .pkt_entry(desc_entry),
      .pkt_resp(desc_resp_reg[order_handle]),
      .ram_read_valid(ram_read_valid),
      .ram_read_slot(ram_read_slot),
      .return_valid(return_valid),
      .return_slot0(return_slot0),
      .return_slot1(return_slot1),
      .bank0_rdata(bank0_rdata),
      .bank1_rdata(bank1_rdata),
      .done_valid(unpack_done_valid),
      .done_handle(unpack_done_handle),
      .release_valid(rd_release_valid),
      .release_entry(rd_release_entry),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  // Pass B through, dropped while the tile is isolated
  assign s_axi_bid = s_b_id;
  assign s_axi_bresp = s_b_resp;
  assign s_axi_bvalid = s_b_valid && !tile_isolated;
  assign s_b_ready = s_axi_bready || tile_isolated;

endmodule
