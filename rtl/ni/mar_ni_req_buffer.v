// Write data store

`include "mar_defs.vh"

module mar_ni_req_buffer #(
    parameter FLITS   = 32,
    parameter COUNT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire [`MAR_DATA_W-1:0] s_data,
    input wire [`MAR_STRB_W-1:0] s_strb,
    output wire m_valid,
    input wire m_ready,
    output wire [`MAR_FLIT_W-1:0] m_flit,
    output wire [COUNT_W-1:0] level
);

  localparam PTR_W = $clog2(FLITS);
  localparam BANK_ROWS = 64;
  localparam BANK_ADDR_W = 6;
  localparam AHEAD = 2;
  localparam AHEAD_COUNT_W = 2;

  // Ring over two one-port banks, even flits in bank 0
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W:0] stored_reg;
  reg [COUNT_W-1:0] level_reg;
  reg [`MAR_STRB_W-1:0] strb_reg[0:FLITS-1];

  // Bank read returning this cycle
  reg fetch_reg;
  reg fetch_bank_reg;
  reg [`MAR_STRB_W-1:0] fetch_strb_reg;

  // Flit whose bank write waits a cycle behind a read
  reg hold_reg;
  reg hold_bank_reg;
  reg [BANK_ADDR_W-1:0] hold_row_reg;
  reg [`MAR_DATA_W-1:0] hold_data_reg;

  wire pop;
  wire ahead_room;
  wire bypass;
  wire store;
  wire read_wanted;
  wire collide;
  wire ram_write;
  wire ram_read;
  wire write_bank;
  wire [BANK_ADDR_W-1:0] store_row;
  wire [BANK_ADDR_W-1:0] write_row;
  wire [BANK_ADDR_W-1:0] read_row;
  wire [`MAR_DATA_W-1:0] write_data;
  wire [`MAR_DATA_W-1:0] bank0_rdata;
  wire [`MAR_DATA_W-1:0] bank1_rdata;
  wire [`MAR_DATA_W-1:0] fetch_data;
  wire [AHEAD_COUNT_W-1:0] ahead_level;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire ahead_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop = m_valid && m_ready;

  // Keep the next flits ready in registers, so a packet leaves at one flit per cycle.
  // Room counts the read in flight and the pop of this cycle.
  assign ahead_room = ({1'b0, ahead_level} + {{AHEAD_COUNT_W{1'b0}}, fetch_reg}) <
      (AHEAD[AHEAD_COUNT_W:0] + {{AHEAD_COUNT_W{1'b0}}, pop});

  // Pass a flit straight to the registers when nothing older waits in the banks.
  // This push lands in the same cycle, so it needs a free register and cannot count the pop.
  assign bypass = s_valid && (ahead_level != AHEAD[AHEAD_COUNT_W-1:0]) &&
      (stored_reg == {(PTR_W + 1) {1'b0}}) && !fetch_reg;
  assign store = s_valid && !bypass;

  // Read the oldest flit in the banks. A held flit is the newest, so it is never the one read.
  assign read_wanted = ahead_room && (stored_reg != {{PTR_W{1'b0}}, hold_reg});

  // Give a new flit's bank to the read and write the flit a cycle later. A read that lost
  // each collision would fall into step with the writes and leave a packet at half rate.
  assign collide = store && read_wanted && (write_ptr_reg[0] == read_ptr_reg[0]);
  assign ram_write = hold_reg || (store && !collide);
  assign write_bank = hold_reg ? hold_bank_reg : write_ptr_reg[0];
  assign ram_read = read_wanted && !(hold_reg && (hold_bank_reg == read_ptr_reg[0]));

  assign store_row = {{(BANK_ADDR_W - PTR_W + 1) {1'b0}}, write_ptr_reg[PTR_W-1:1]};
  assign write_row = hold_reg ? hold_row_reg : store_row;
  assign write_data = hold_reg ? hold_data_reg : s_data;
  assign read_row = {{(BANK_ADDR_W - PTR_W + 1) {1'b0}}, read_ptr_reg[PTR_W-1:1]};

  mar_ram_sp #(
      .DEPTH (BANK_ROWS),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank0 (
      .clk(clk),
      .ce((ram_write && !write_bank) || (ram_read && !read_ptr_reg[0])),
      .we(ram_write && !write_bank),
      .addr((ram_write && !write_bank) ? write_row : read_row),
      .wdata(write_data),
      .rdata(bank0_rdata)
  );

  mar_ram_sp #(
      .DEPTH (BANK_ROWS),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank1 (
      .clk(clk),
      .ce((ram_write && write_bank) || (ram_read && read_ptr_reg[0])),
      .we(ram_write && write_bank),
      .addr((ram_write && write_bank) ? write_row : read_row),
      .wdata(write_data),
      .rdata(bank1_rdata)
  );

  // Step the pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      stored_reg <= {(PTR_W + 1) {1'b0}};
      level_reg <= {COUNT_W{1'b0}};
      fetch_reg <= 1'b0;
      hold_reg <= 1'b0;
    end else begin
      if (store) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{PTR_W{1'b0}}, store} - {{PTR_W{1'b0}}, ram_read};
      level_reg  <= level_reg + {{(COUNT_W - 1) {1'b0}}, s_valid} - {{(COUNT_W - 1) {1'b0}}, pop};
      fetch_reg  <= ram_read;
      hold_reg   <= store && (hold_reg || collide);
    end
  end

  // Hold a flit that lost its bank, or that arrives while the held one is written
  always @(posedge clk) begin
    if (store && (hold_reg || collide)) begin
      hold_bank_reg <= write_ptr_reg[0];
      hold_row_reg  <= store_row;
      hold_data_reg <= s_data;
    end
  end

  always @(posedge clk) begin
    if (store) begin
      strb_reg[write_ptr_reg] <= s_strb;
    end
    if (ram_read) begin
      fetch_bank_reg <= read_ptr_reg[0];
      fetch_strb_reg <= strb_reg[read_ptr_reg];
    end
  end

  assign fetch_data = fetch_bank_reg ? bank1_rdata : bank0_rdata;

  mar_fifo #(
      .WIDTH  (`MAR_FLIT_W),
      .DEPTH  (AHEAD),
      .COUNT_W(AHEAD_COUNT_W)
  ) u_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fetch_reg || bypass),
      .s_ready(ahead_ready),
      .s_data(fetch_reg ? {fetch_strb_reg, fetch_data} : {s_strb, s_data}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_flit),
      .level(ahead_level)
  );

  assign level = level_reg;

endmodule
