// Target ejection lanes

`include "mar_defs.vh"

module mar_ni_tgt_eject (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    input wire s_lane,
    input wire [`MAR_FLIT_W+1:0] s_data,
    output wire [1:0] s_room,

    output wire [1:0] m_valid,
    output wire [`MAR_FLIT_W+1:0] m0_data,
    output wire [`MAR_FLIT_W+1:0] m1_data,
    input wire [1:0] m_ready
);

  localparam WIDTH = `MAR_FLIT_W + 2;
  localparam ROW_W = 5;
  localparam PTR_W = `MAR_SLOT_W;
  localparam STORED_W = `MAR_CREDIT_W;
  localparam [STORED_W-1:0] LANE_ROWS = `MAR_VC_DEPTH;
  localparam [2:0] FRONT_DEPTH = 3'd2;

  // Flits behind the front of each lane wait in the register file
  reg [PTR_W-1:0] write_ptr_reg[0:1];
  reg [PTR_W-1:0] read_ptr_reg[0:1];
  reg [STORED_W-1:0] stored_reg[0:1];

  wire [1:0] front_ready;
  wire [1:0] front_valid;
  wire [1:0] front_level[0:1];
  wire [WIDTH-1:0] front_data[0:1];
  wire [1:0] front_push;
  wire [WIDTH-1:0] front_in[0:1];
  wire [1:0] fetching;
  wire [1:0] front_room;
  wire [1:0] stored_any;
  wire [1:0] fetch_want;
  wire fetch_issue;
  wire fetch_lane;
  wire [1:0] bypass;
  wire store_write;
  wire [WIDTH-1:0] store_data;

  // Count the front with this cycle's pop, so one lane can drain a flit per cycle. The fetched
  // flit lands a cycle later, when the pop has made room. A flit that goes straight to the front
  // lands at once, so it needs room without the pop.
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_room
      assign front_room[lane] = ({1'b0, front_level[lane]} + {2'b00, fetching[lane]}) <
          (FRONT_DEPTH + {2'b00, m_ready[lane] && front_valid[lane]});
      assign stored_any[lane] = stored_reg[lane] != {STORED_W{1'b0}};
      assign fetch_want[lane] = stored_any[lane] && front_room[lane];
      assign bypass[lane] = s_valid && (s_lane == lane) && !stored_any[lane] && !fetching[lane] &&
          front_ready[lane];
      assign s_room[lane] = stored_reg[lane] != LANE_ROWS;
    end
  endgenerate

  // Fetch one flit per cycle for the two fronts
  mar_ni_tgt_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .request(fetch_want),
      .issue(fetch_issue),
      .lane(fetch_lane),
      .landing(fetching)
  );

  assign store_write = s_valid && !bypass[s_lane];

  mar_ram_tp #(
      .DEPTH (32),
      .WIDTH (WIDTH),
      .ADDR_W(ROW_W)
  ) u_store (
      .clk(clk),
      .write(store_write),
      .write_addr({{(ROW_W - PTR_W - 1) {1'b0}}, s_lane, write_ptr_reg[s_lane]}),
      .write_data(s_data),
      .read(fetch_issue),
      .read_addr({{(ROW_W - PTR_W - 1) {1'b0}}, fetch_lane, read_ptr_reg[fetch_lane]}),
      .read_data(store_data)
  );

  // Hold the front flits of each lane in flops
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_front
      assign front_push[lane] = fetching[lane] || bypass[lane];
      assign front_in[lane]   = fetching[lane] ? store_data : s_data;

      mar_fifo #(
          .WIDTH  (WIDTH),
          .DEPTH  (FRONT_DEPTH),
          .COUNT_W(2)
      ) u_front (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(front_push[lane]),
          .s_ready(front_ready[lane]),
          .s_data(front_in[lane]),
          .m_valid(front_valid[lane]),
          .m_ready(m_ready[lane]),
          .m_data(front_data[lane]),
          .level(front_level[lane])
      );
    end
  endgenerate

  assign m_valid = front_valid;
  assign m0_data = front_data[0];
  assign m1_data = front_data[1];

  // Step the pointers
  always @(posedge clk) begin : pointer_update
    integer l;

    if (!rst_n) begin
      write_ptr_reg[0] <= {PTR_W{1'b0}};
      write_ptr_reg[1] <= {PTR_W{1'b0}};
      read_ptr_reg[0] <= {PTR_W{1'b0}};
      read_ptr_reg[1] <= {PTR_W{1'b0}};
      stored_reg[0] <= {STORED_W{1'b0}};
      stored_reg[1] <= {STORED_W{1'b0}};
    end else begin
      for (l = 0; l < 2; l = l + 1) begin
        if (store_write && (s_lane == l[0])) begin
          write_ptr_reg[l] <= write_ptr_reg[l] + 1'b1;
        end
        if (fetch_issue && (fetch_lane == l[0])) begin
          read_ptr_reg[l] <= read_ptr_reg[l] + 1'b1;
        end
        stored_reg[l] <= stored_reg[l] + {{(STORED_W - 1) {1'b0}}, store_write && (s_lane == l[0])} -
            {{(STORED_W - 1) {1'b0}}, fetch_issue && (fetch_lane == l[0])};
      end
    end
  end

endmodule
