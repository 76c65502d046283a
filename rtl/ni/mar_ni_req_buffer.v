// Write data store

`include "mar_defs.vh"

module mar_ni_req_buffer #(
    parameter FLITS   = 32,
    parameter COUNT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire s_lane,
    input wire [`MAR_DATA_W-1:0] s_data,
    input wire [`MAR_STRB_W-1:0] s_strb,
    output wire [`MAR_LANES-1:0] m_valid,
    input wire [`MAR_LANES-1:0] m_ready,
    output wire [`MAR_LANES*`MAR_FLIT_W-1:0] m_flit,
    output wire [`MAR_LANES*COUNT_W-1:0] level
);

  localparam PTR_W = $clog2(FLITS);
  localparam BANK_ROWS = 64;
  localparam BANK_ADDR_W = 6;
  localparam STRB_ROWS = `MAR_LANES * FLITS / 2;
  localparam AHEAD = 2;
  localparam AHEAD_COUNT_W = 2;

  // One ring per lane over two one-port banks, even flits of a lane in bank 0
  reg [PTR_W-1:0] write_ptr_reg[0:`MAR_LANES-1];
  reg [PTR_W-1:0] read_ptr_reg[0:`MAR_LANES-1];
  reg [PTR_W:0] stored_reg[0:`MAR_LANES-1];
  reg [COUNT_W-1:0] level_reg[0:`MAR_LANES-1];
  reg read_turn_reg;

  // Bank read returning this cycle
  reg fetch_reg;
  reg fetch_lane_reg;
  reg fetch_bank_reg;

  // Flit whose bank write waits a cycle behind a read
  reg hold_reg;
  reg hold_lane_reg;
  reg hold_bank_reg;
  reg [BANK_ADDR_W-1:0] hold_row_reg;
  reg [`MAR_DATA_W-1:0] hold_data_reg;

  wire [`MAR_LANES-1:0] pop;
  wire [`MAR_LANES-1:0] fetching;
  wire [`MAR_LANES-1:0] ahead_room;
  wire [`MAR_LANES-1:0] bypass;
  wire [`MAR_LANES-1:0] read_want;
  wire [`MAR_LANES-1:0] read_blocked;
  wire [`MAR_LANES*AHEAD_COUNT_W-1:0] ahead_level;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MAR_LANES-1:0] ahead_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire store;
  wire read_wanted;
  wire read_lane;
  wire read_bank;
  wire store_bank;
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
  wire [PTR_W-1:0] store_strb_row;
  wire [PTR_W-1:0] read_strb_row;
  wire [`MAR_STRB_W-1:0] strb0_rdata;
  wire [`MAR_STRB_W-1:0] strb1_rdata;
  wire [`MAR_STRB_W-1:0] fetch_strb;
  integer l;

  genvar lane;
  generate
    for (lane = 0; lane < `MAR_LANES; lane = lane + 1) begin : g_lane
      wire [AHEAD_COUNT_W-1:0] own_level;

      assign own_level = ahead_level[lane*AHEAD_COUNT_W+:AHEAD_COUNT_W];
      assign pop[lane] = m_valid[lane] && m_ready[lane];
      assign fetching[lane] = fetch_reg && (fetch_lane_reg == lane);

      // Keep the next flits of each lane ready in registers, so a packet leaves at one flit
      // per cycle. Room counts the read in flight and the pop of this cycle.
      assign ahead_room[lane] = ({1'b0, own_level} + {{AHEAD_COUNT_W{1'b0}}, fetching[lane]}) <
          (AHEAD[AHEAD_COUNT_W:0] + {{AHEAD_COUNT_W{1'b0}}, pop[lane]});

      // Pass a flit straight to the registers when nothing older of its lane waits.
      // This push lands in the same cycle, so it needs a free register and cannot count the pop.
      assign bypass[lane] = s_valid && (s_lane == lane) && (own_level != AHEAD[AHEAD_COUNT_W-1:0]) &&
          (stored_reg[lane] == {(PTR_W + 1) {1'b0}}) && !fetching[lane];

      // Read the oldest flit of the lane. A held flit is the newest, so it is never the one read.
      assign read_want[lane] = ahead_room[lane] &&
          (stored_reg[lane] != {{PTR_W{1'b0}}, hold_reg && (hold_lane_reg == lane)});

      // Note which lane's read would meet a bank write this cycle
      assign read_blocked[lane] = (hold_reg && (hold_bank_reg == read_ptr_reg[lane][0])) ||
          (store && (store_bank == read_ptr_reg[lane][0]));

      mar_fifo #(
          .WIDTH  (`MAR_FLIT_W),
          .DEPTH  (AHEAD),
          .COUNT_W(AHEAD_COUNT_W)
      ) u_ahead (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(fetching[lane] || bypass[lane]),
          .s_ready(ahead_ready[lane]),
          .s_data(fetching[lane] ? {fetch_strb, fetch_data} : {s_strb, s_data}),
          .m_valid(m_valid[lane]),
          .m_ready(m_ready[lane]),
          .m_data(m_flit[lane*`MAR_FLIT_W+:`MAR_FLIT_W]),
          .level(ahead_level[lane*AHEAD_COUNT_W+:AHEAD_COUNT_W])
      );

      assign level[lane*COUNT_W+:COUNT_W] = level_reg[lane];
    end
  endgenerate

  assign store = s_valid && !(|bypass);
  assign store_bank = write_ptr_reg[s_lane][0];
  assign store_row = {{(BANK_ADDR_W - PTR_W) {1'b0}}, s_lane, write_ptr_reg[s_lane][PTR_W-1:1]};

  // Pick the lane to read, away from a bank being written, else in turn
  assign read_wanted = |read_want;
  assign read_lane = read_want[1] && (!read_want[0] || (read_blocked[0] && !read_blocked[1]) ||
      (read_turn_reg && !(read_blocked[1] && !read_blocked[0])));
  assign read_bank = read_ptr_reg[read_lane][0];
  assign read_row = {{(BANK_ADDR_W - PTR_W) {1'b0}}, read_lane, read_ptr_reg[read_lane][PTR_W-1:1]};

  // Give a new flit's bank to the read and write the flit a cycle later. A read that lost
  // each collision would fall into step with the writes and leave a packet at half rate.
  assign collide = store && read_wanted && (store_bank == read_bank);
  assign ram_write = hold_reg || (store && !collide);
  assign write_bank = hold_reg ? hold_bank_reg : store_bank;
  assign ram_read = read_wanted && !(hold_reg && (hold_bank_reg == read_bank));

  assign write_row = hold_reg ? hold_row_reg : store_row;
  assign write_data = hold_reg ? hold_data_reg : s_data;

  mar_ram_sp #(
      .DEPTH (BANK_ROWS),
      .WIDTH (`MAR_DATA_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank0 (
      .clk(clk),
      .ce((ram_write && !write_bank) || (ram_read && !read_bank)),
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
      .ce((ram_write && write_bank) || (ram_read && read_bank)),
      .we(ram_write && write_bank),
      .addr((ram_write && write_bank) ? write_row : read_row),
      .wdata(write_data),
      .rdata(bank1_rdata)
  );

  // Step the pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      for (l = 0; l < `MAR_LANES; l = l + 1) begin
        write_ptr_reg[l] <= {PTR_W{1'b0}};
        read_ptr_reg[l]  <= {PTR_W{1'b0}};
        stored_reg[l]    <= {(PTR_W + 1) {1'b0}};
        level_reg[l]     <= {COUNT_W{1'b0}};
      end
      read_turn_reg <= 1'b0;
      fetch_reg <= 1'b0;
      fetch_lane_reg <= 1'b0;
      hold_reg <= 1'b0;
    end else begin
      for (l = 0; l < `MAR_LANES; l = l + 1) begin
        if (store && (s_lane == l[0])) begin
          write_ptr_reg[l] <= write_ptr_reg[l] + 1'b1;
        end
        if (ram_read && (read_lane == l[0])) begin
          read_ptr_reg[l] <= read_ptr_reg[l] + 1'b1;
        end
        stored_reg[l] <= stored_reg[l] + {{PTR_W{1'b0}}, store && (s_lane == l[0])} -
            {{PTR_W{1'b0}}, ram_read && (read_lane == l[0])};
        level_reg[l] <= level_reg[l] + {{(COUNT_W - 1) {1'b0}}, s_valid && (s_lane == l[0])} -
            {{(COUNT_W - 1) {1'b0}}, pop[l]};
      end
      if (ram_read) begin
        read_turn_reg <= !read_lane;
      end
      fetch_reg <= ram_read;
      fetch_lane_reg <= read_lane;
      hold_reg <= store && (hold_reg || collide);
    end
  end

  // Hold a flit that lost its bank, or that arrives while the held one is written
  always @(posedge clk) begin
    if (store && (hold_reg || collide)) begin
      hold_lane_reg <= s_lane;
      hold_bank_reg <= store_bank;
      hold_row_reg  <= store_row;
      hold_data_reg <= s_data;
    end
  end

  // Keep the strobes of each bank in a register file beside it
  // A strobe is written as its flit is stored, even when the bank write of the flit waits a
  // cycle behind a read. No row is written and read in one cycle, because a lane reads only
  // while it holds a stored flit and stores only while it has room, so its two pointers differ.
  assign store_strb_row = {s_lane, write_ptr_reg[s_lane][PTR_W-1:1]};
  assign read_strb_row  = {read_lane, read_ptr_reg[read_lane][PTR_W-1:1]};

  mar_ram_tp #(
      .DEPTH (STRB_ROWS),
      .WIDTH (`MAR_STRB_W),
      .ADDR_W(PTR_W)
  ) u_strobes0 (
      .clk(clk),
      .write(store && !store_bank),
      .write_addr(store_strb_row),
      .write_data(s_strb),
      .read(ram_read && !read_bank),
      .read_addr(read_strb_row),
      .read_data(strb0_rdata)
  );

  mar_ram_tp #(
      .DEPTH (STRB_ROWS),
      .WIDTH (`MAR_STRB_W),
      .ADDR_W(PTR_W)
  ) u_strobes1 (
      .clk(clk),
      .write(store && store_bank),
      .write_addr(store_strb_row),
      .write_data(s_strb),
      .read(ram_read && read_bank),
      .read_addr(read_strb_row),
      .read_data(strb1_rdata)
  );

  always @(posedge clk) begin
    if (ram_read) begin
      fetch_bank_reg <= read_bank;
    end
  end

  assign fetch_data = fetch_bank_reg ? bank1_rdata : bank0_rdata;
  assign fetch_strb = fetch_bank_reg ? strb1_rdata : strb0_rdata;

endmodule
