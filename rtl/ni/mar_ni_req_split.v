// Burst split into packets

`include "mar_defs.vh"

module mar_ni_req_split #(
    parameter WINDOW_W = $clog2(`MAR_PKT_BYTES)
) (
    input wire [`MAR_ADDR_W-1:0] addr,
    input wire [`MAR_LEN_W:0] left,
    input wire [`MAR_SIZE_W-1:0] size,
    input wire [`MAR_BURST_W-1:0] burst,
    input wire [WINDOW_W-1:0] wrap_mask,
    output wire [`MAR_LEN_W:0] beats,
    output wire [`MAR_LEN_W-1:0] len,
    output wire [`MAR_FLITS_W-1:0] flits,
    output wire [`MAR_ADDR_W-1:0] next_addr,
    output wire last
);

  localparam WORD_LSB = 5;
  localparam SPAN_W = WINDOW_W + 1;
  localparam [SPAN_W-1:0] PKT_BEATS = `MAR_PKT_FLITS;

  wire fixed;
  wire wrap;
  wire [WINDOW_W-1:0] low;
  wire [WINDOW_W-1:0] size_mask;
  wire [WINDOW_W-1:0] aligned;
  wire [SPAN_W-1:0] room_bytes;
  wire [SPAN_W-1:0] room_beats;
  wire [SPAN_W-1:0] span;
  wire [SPAN_W-1:0] last_start;
  // Only the word index of the last byte is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MAR_FLITS_W-1:0] word_flits;
  wire [`MAR_ADDR_W-WINDOW_W-1:0] window;
  wire [`MAR_ADDR_W-WINDOW_W-1:0] window_after;

  assign fixed = burst == `MAR_BURST_FIXED;
  assign wrap = burst == `MAR_BURST_WRAP;
  assign low = addr[WINDOW_W-1:0];
  assign size_mask = ~({WINDOW_W{1'b1}} << size);
  assign aligned = low & ~size_mask;

  // Room to the window end, or to the wrap boundary
  assign room_bytes = wrap ? ({1'b0, wrap_mask} + 1'b1 - {1'b0, low & wrap_mask}) : ({1'b1, {WINDOW_W{1'b0}}} - {1'b0, aligned});
  assign room_beats = fixed ? PKT_BEATS : (room_bytes >> size);
  assign beats = (left < room_beats) ? left : room_beats;
  assign len = beats[`MAR_LEN_W-1:0] - 1'b1;
  assign last = beats == left;

  // Count the words the piece touches
  assign span = (beats - 1'b1) << size;
  assign last_start = {1'b0, aligned} + span;
  assign last_byte = last_start + {1'b0, size_mask};
  assign word_flits = {1'b0, last_byte[WINDOW_W-1:WORD_LSB]} - {1'b0, low[WINDOW_W-1:WORD_LSB]} + 1'b1;
  assign flits = fixed ? beats[`MAR_FLITS_W-1:0] : word_flits;

  // Address of the next piece
  // The next piece exists only when this one is not the last, and then it starts at the next
  // window (INCR), at the wrap base (WRAP) or at the same address (FIXED). Taking it from the
  // burst type keeps the piece size off the address recurrence.
  assign window = addr[`MAR_ADDR_W-1:WINDOW_W];
  assign window_after = window + 1'b1;
  assign next_addr = fixed ? addr : wrap ? {window, low & ~wrap_mask} : {window_after, {WINDOW_W{1'b0}}};

endmodule
