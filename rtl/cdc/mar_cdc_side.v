// Asynchronous FIFO pointer half

`include "mar_defs.vh"

module mar_cdc_side (
    input wire clk,
    input wire rst_n,
    input wire peer_rst_n,
    input wire advance,
    input wire peer_flag,
    input wire peer_ack,
    input wire [`MAR_CDC_PTR_W-1:0] peer_gray,
    output wire flag,
    output wire ack,
    output wire [`MAR_CDC_PTR_W-1:0] gray,
    output wire [`MAR_CDC_PTR_W-2:0] address,
    output wire [`MAR_CDC_PTR_W-1:0] peer_gray_sync,
    output wire frozen,
    output wire open
);

  localparam PTR_W = `MAR_CDC_PTR_W;
  localparam STATE_W = 2;
  localparam ST_RUN = 2'd0;
  localparam ST_HOLD = 2'd1;
  localparam ST_CLEAR = 2'd2;
  localparam ST_SETTLE = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg frozen_reg;
  reg frozen_next;
  reg ack_reg;
  reg flag_reg;
  reg [PTR_W-1:0] binary_reg;
  reg [PTR_W-1:0] binary_next;
  reg [PTR_W-1:0] gray_reg;
  wire peer_rst_sync_n;
  wire both_reset;
  wire peer_flag_sync;
  wire peer_ack_sync;
  wire peer_cleared;
  wire clear;

  // See the peer reset
  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(0)
  ) u_peer_rst_sync (
      .clk(clk),
      .rst_n(1'b1),
      .d(peer_rst_n),
      .q(peer_rst_sync_n)
  );

  // Reset the handshake only while both domains are in reset, because it must keep running
  // through a reset of one domain alone. Both halves are parked where a finished handshake of
  // two resets leaves them, and the peer is closed meanwhile, so the forced clear is safe.
  assign both_reset = !rst_n && !peer_rst_sync_n;

  // Synchronize the peer handshake and pointer
  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1)
  ) u_flag_sync (
      .clk(clk),
      .rst_n(!both_reset),
      .d(peer_flag),
      .q(peer_flag_sync)
  );

  mar_sync_cell #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1)
  ) u_ack_sync (
      .clk(clk),
      .rst_n(!both_reset),
      .d(peer_ack),
      .q(peer_ack_sync)
  );

  mar_sync_cell #(
      .WIDTH(PTR_W),
      .STAGES(2),
      .RESET_VALUE(0)
  ) u_ptr_sync (
      .clk(clk),
      .rst_n(!both_reset),
      .d(peer_gray),
      .q(peer_gray_sync)
  );

  assign peer_cleared = peer_gray_sync == {PTR_W{1'b0}};

  // Own reset handshake
  // The reset is an input of this machine rather than its reset, so that a reset in the middle
  // of a handshake finishes it. Every encoding is a legal state, and a held reset leads from
  // any of them to CLEAR.
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_RUN: begin
        if (!rst_n) begin
          state_next = ST_HOLD;
        end
      end
      ST_HOLD: begin
        if (peer_ack_sync) begin
          state_next = ST_CLEAR;
        end
      end
      ST_CLEAR: begin
        if (rst_n && peer_cleared) begin
          state_next = ST_SETTLE;
        end
      end
      default: begin
        if (!peer_ack_sync) begin
          state_next = rst_n ? ST_RUN : ST_HOLD;
        end
      end
    endcase
  end

  // Peer reset response
  // Freeze on the peer flag and stay frozen until the peer has left reset and its pointer
  // reads zero here.
  always @(*) begin
    if (!frozen_reg) begin
      frozen_next = peer_flag_sync;
    end else begin
      frozen_next = peer_flag_sync || !peer_cleared;
    end
  end

  // Clear the pointer only while the peer ignores it
  assign clear = frozen_reg || frozen_next || (state_reg == ST_CLEAR) ||
      ((state_reg == ST_HOLD) && peer_ack_sync);

  always @(*) begin
    binary_next = binary_reg;
    if (clear) begin
      binary_next = {PTR_W{1'b0}};
    end else if (advance) begin
      binary_next = binary_reg + 1'b1;
    end
  end

  // Handshake and pointer registers
  always @(posedge clk) begin
    if (both_reset) begin
      state_reg <= ST_CLEAR;
      flag_reg <= 1'b1;
      frozen_reg <= 1'b1;
      ack_reg <= 1'b1;
      binary_reg <= {PTR_W{1'b0}};
      gray_reg <= {PTR_W{1'b0}};
    end else begin
      state_reg <= state_next;
      flag_reg <= (state_next == ST_HOLD) || (state_next == ST_CLEAR);
      frozen_reg <= frozen_next;
      ack_reg <= frozen_reg;
      binary_reg <= binary_next;
      gray_reg <= binary_next ^ (binary_next >> 1);
    end
  end

  // Outputs
  // The flag crosses to the other clock, so it comes straight from a flop. A decode of the
  // state would glitch on the hold-to-clear step, where both state bits change.
  assign flag = flag_reg;
  assign ack = ack_reg;
  assign gray = gray_reg;
  assign address = binary_reg[PTR_W-2:0];
  assign frozen = frozen_reg;
  assign open = rst_n && (state_reg == ST_RUN) && !frozen_reg;

endmodule
