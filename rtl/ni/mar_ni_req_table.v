// Outstanding entries

`include "mar_defs.vh"

module mar_ni_req_table #(
    parameter WRITE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire tile_isolated,
    input wire tile_was_isolated,
    input wire admit_valid,
    input wire [`MAR_AXI_ID_W-1:0] admit_id,
    input wire [`MAR_ADDR_W-1:0] admit_addr,
    input wire [`MAR_NODE_W-1:0] admit_node,
    input wire admit_decerr,
    input wire admit_new_path,
    input wire admit_new_lane,
    output wire admit_allowed,
    output wire admit_new_group,
    output wire [`MAR_OST_W-1:0] admit_entry,
    output wire [`MAR_RID_W-1:0] admit_rid,
    output wire admit_path,
    output wire admit_lane,
    input wire issue_valid,
    input wire issue_sent,
    input wire issue_last,
    input wire [`MAR_OST_W-1:0] issue_entry,
    input wire land_valid,
    input wire [`MAR_OST_W-1:0] land_entry,
    input wire [`MAR_RESP_W-1:0] land_resp,
    input wire release_valid,
    input wire [`MAR_OST_W-1:0] release_entry,
    output wire m_b_valid,
    input wire m_b_ready,
    output wire [`MAR_AXI_ID_W-1:0] m_b_id,
    output wire [`MAR_RESP_W-1:0] m_b_resp,
    output reg err_valid,
    output reg [`MAR_RESP_W-1:0] err_resp,
    output reg [`MAR_ADDR_W-1:0] err_addr,
    output reg [`MAR_AXI_ID_W-1:0] err_id,
    output reg [`MAR_NODE_W-1:0] err_node,
    output wire busy
);

  localparam ENTRIES = `MAR_OUTSTANDING;
  localparam COUNT_W = `MAR_OST_W + 1;

  // Error log record fields, low to high
  localparam L_ADDR = 0;
  localparam L_NODE = L_ADDR + `MAR_ADDR_W;
  localparam LOG_W = L_NODE + `MAR_NODE_W;

  // Outstanding entries
  reg [ENTRIES-1:0] active_reg;
  reg [ENTRIES-1:0] all_issued_reg;
  reg [ENTRIES-1:0] waiting_b_reg;
  reg [COUNT_W-1:0] issued_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] landed_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] released_reg[0:ENTRIES-1];
  reg [`MAR_RESP_W-1:0] worst_reg[0:ENTRIES-1];
  reg [`MAR_AXI_ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [`MAR_RID_W-1:0] rid_reg[0:ENTRIES-1];

  // Failed transaction waiting for its log record
  reg log_valid_reg;
  reg [`MAR_RESP_W-1:0] log_resp_reg;
  reg [`MAR_AXI_ID_W-1:0] log_id_reg;

  reg [`MAR_OST_W-1:0] free_entry;
  reg entry_free;
  reg [ENTRIES-1:0] complete;
  reg [`MAR_OST_W-1:0] retire_entry;
  reg retire_any;
  wire retire;
  wire group_allowed;
  wire land_complete;
  wire [`MAR_RID_W-1:0] retire_rid;
  wire b_push;
  wire b_pop;
  wire [`MAR_OST_W-1:0] b_entry;
  wire b_valid;
  wire free_now;
  wire [`MAR_OST_W-1:0] free_index;
  wire [`MAR_RESP_W-1:0] worst_next;
  wire [LOG_W-1:0] log_record;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire b_ready;
  wire [COUNT_W-1:0] b_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find a free entry
  always @(*) begin : free_search
    integer i;

    free_entry = {`MAR_OST_W{1'b0}};
    entry_free = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!active_reg[i]) begin
        free_entry = i[`MAR_OST_W-1:0];
        entry_free = 1'b1;
      end
    end
  end

  // Ordering groups
  mar_ni_req_group u_group (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_id(admit_id),
      .lookup_node(admit_node),
      .lookup_decerr(admit_decerr),
      .lookup_allowed(group_allowed),
      .lookup_new(admit_new_group),
      .lookup_rid(admit_rid),
      .lookup_path(admit_path),
      .lookup_lane(admit_lane),
      .open_valid(admit_valid),
      .open_path(admit_new_path),
      .open_lane(admit_new_lane),
      .close_valid(free_now),
      .close_rid(retire_rid)
  );

  assign admit_allowed = entry_free && group_allowed;
  assign admit_entry   = free_entry;

  // Free a finished read, or a finished write while isolated, one per cycle
  always @(*) begin : retire_search
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (WRITE != 0) begin
        complete[i] = tile_was_isolated && active_reg[i] && all_issued_reg[i] && !waiting_b_reg[i] &&
            (landed_reg[i] == issued_reg[i]);
      end else begin
        complete[i] = active_reg[i] && all_issued_reg[i] && (released_reg[i] == issued_reg[i]);
      end
    end
    retire_entry = {`MAR_OST_W{1'b0}};
    retire_any   = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (complete[i]) begin
        retire_entry = i[`MAR_OST_W-1:0];
        retire_any   = 1'b1;
      end
    end
  end

  // Queue a write for B on the landing that completes it.
  // Bs must leave in completion order and never through an arbiter over finished entries,
  // because only the arrival order of one group's responses keeps its Bs in issue order.
  assign land_complete = land_valid && all_issued_reg[land_entry] &&
      ((landed_reg[land_entry] + 1'b1) == issued_reg[land_entry]);
  assign b_push = (WRITE != 0) && land_complete && !tile_isolated;
  assign b_pop = b_valid && m_b_ready;
  assign retire = retire_any && !b_pop;

  mar_fifo #(
      .WIDTH  (`MAR_OST_W),
      .DEPTH  (ENTRIES),
      .COUNT_W(COUNT_W)
  ) u_b_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(b_push),
      .s_ready(b_ready),
      .s_data(land_entry),
      .m_valid(b_valid),
      .m_ready(m_b_ready),
      .m_data(b_entry),
      .level(b_level)
  );

  assign m_b_valid = b_valid;
  assign m_b_id = id_reg[b_entry];
  assign m_b_resp = worst_reg[b_entry];

  // An entry is freed on its B, or at once for reads and dropped writes
  assign free_now = b_pop || retire;
  assign free_index = b_pop ? b_entry : retire_entry;
  assign retire_rid = rid_reg[free_index];

  assign worst_next = (land_resp > worst_reg[land_entry]) ? land_resp : worst_reg[land_entry];

  // Update entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {ENTRIES{1'b0}};
      waiting_b_reg <= {ENTRIES{1'b0}};
    end else begin
      if (admit_valid) begin
        active_reg[free_entry] <= 1'b1;
        waiting_b_reg[free_entry] <= 1'b0;
      end
      if (b_push) begin
        waiting_b_reg[land_entry] <= 1'b1;
      end
      if (free_now) begin
        active_reg[free_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (admit_valid) begin
      worst_reg[free_entry] <= `MAR_RESP_OKAY;
      id_reg[free_entry] <= admit_id;
      rid_reg[free_entry] <= admit_rid;
    end
    if (land_valid) begin
      worst_reg[land_entry] <= worst_next;
    end
  end

  // Count packets per entry
  always @(posedge clk) begin : count_regs
    integer i;

    if (!rst_n) begin
      all_issued_reg <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        issued_reg[i]   <= {COUNT_W{1'b0}};
        landed_reg[i]   <= {COUNT_W{1'b0}};
        released_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (admit_valid) begin
        all_issued_reg[free_entry] <= 1'b0;
        issued_reg[free_entry] <= {COUNT_W{1'b0}};
        landed_reg[free_entry] <= {COUNT_W{1'b0}};
        released_reg[free_entry] <= {COUNT_W{1'b0}};
      end
      if (issue_valid) begin
        if (issue_sent) begin
          issued_reg[issue_entry] <= issued_reg[issue_entry] + 1'b1;
        end
        if (issue_last) begin
          all_issued_reg[issue_entry] <= 1'b1;
        end
      end
      if (land_valid) begin
        landed_reg[land_entry] <= landed_reg[land_entry] + 1'b1;
      end
      if (release_valid) begin
        released_reg[release_entry] <= released_reg[release_entry] + 1'b1;
      end
    end
  end

  // Keep the address and node of every entry in a register file
  // They are read only for the error log, so the read is started on every landing and the
  // record is used a cycle later. An entry lands at the earliest several cycles after its
  // admission wrote the row, so the read never meets that write.
  mar_ram_tp #(
      .DEPTH (ENTRIES),
      .WIDTH (LOG_W),
      .ADDR_W(`MAR_OST_W)
  ) u_log_ram (
      .clk(clk),
      .write(admit_valid),
      .write_addr(free_entry),
      .write_data({admit_node, admit_addr}),
      .read(land_valid),
      .read_addr(land_entry),
      .read_data(log_record)
  );

  // Log a failed transaction once, on the landing that completes it, with its most severe response
  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      log_valid_reg <= land_complete && worst_next[1];
      err_valid <= log_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (land_complete) begin
      log_resp_reg <= worst_next;
      log_id_reg   <= id_reg[land_entry];
    end
  end

  always @(posedge clk) begin
    if (log_valid_reg) begin
      err_resp <= log_resp_reg;
      err_addr <= log_record[L_ADDR+:`MAR_ADDR_W];
      err_id   <= log_id_reg;
      err_node <= log_record[L_NODE+:`MAR_NODE_W];
    end
  end

  assign busy = |active_reg;

endmodule
