// Target write table testbench

`timescale 1ns / 1ps
`include "mar_defs.vh"

module mar_ni_tgt_wtab_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alloc_valid = 1'b0;
  logic alloc_memory = 1'b0;
  logic [`MAR_RESP_W-1:0] alloc_resp = '0;
  logic [`MAR_M_ID_W-1:0] alloc_id = '0;
  logic [`MAR_FLIT_W-1:0] alloc_head = '0;
  logic [`MAR_M_ID_W-1:0] b_id = '0;
  logic [`MAR_RESP_W-1:0] b_resp = '0;
  logic b_valid = 1'b0;
  wire b_ready;
  wire [1:0] alloc_ready;
  wire [1:0] flit_valid;
  wire [`MAR_FLIT_W-1:0] flit0_data;
  wire [`MAR_FLIT_W-1:0] flit1_data;
  wire memory_busy;

  int passed = 0;
  int failed = 0;
  int test_errors;
  int memory_order[$];
  int lane_order[$];
  int decerr_tags[$];
  int b_refused;

  always #1 clk = !clk;

  mar_ni_tgt_wtab u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tile_isolated(1'b0),
      .alloc_ready(alloc_ready),
      .alloc_valid(alloc_valid),
      .alloc_memory(alloc_memory),
      .alloc_resp(alloc_resp),
      .alloc_id(alloc_id),
      .alloc_head(alloc_head),
      .m_axi_bid(b_id),
      .m_axi_bresp(b_resp),
      .m_axi_bvalid(b_valid),
      .m_axi_bready(b_ready),
      .m_flit_valid(flit_valid),
      .m_flit0_data(flit0_data),
      .m_flit1_data(flit1_data),
      .m_flit_ready(2'b11),
      .memory_busy(memory_busy)
  );

  // Record the tags of the memory's answers on lane 0
  always @(posedge clk) begin
    if (rst_n && flit_valid[0]) begin
      $display("  lane 0 response tag %0d resp %0d", flit0_data[`MAR_H_TAG], flit0_data[`MAR_H_RESP]);
      if (flit0_data[`MAR_H_RESP] == `MAR_RESP_OKAY) lane_order.push_back(int'(flit0_data[`MAR_H_TAG]));
      else if (flit0_data[`MAR_H_RESP] == `MAR_RESP_DECERR) decerr_tags.push_back(int'(flit0_data[`MAR_H_TAG]));
    end
  end

  // Count the Bs presented while the table refused them, which would break the intended order
  always @(posedge clk) begin
    if (rst_n && b_valid && !b_ready) b_refused++;
  end

  // Take one write on lane 0, for the memory or answered at once with DECERR
  task automatic allocate(int id, bit memory);
    @(negedge clk);
    if (!alloc_ready[0]) begin
      $display("  no room on lane 0 for tag %0d", id);
      test_errors++;
    end
    alloc_valid = 1'b1;
    alloc_memory = memory;
    alloc_resp = `MAR_RESP_DECERR;
    alloc_id = `MAR_M_ID_W'(id);
    alloc_head = '0;
    alloc_head[`MAR_H_TAG] = `MAR_TAG_W'(id);
    alloc_head[`MAR_H_LANE] = 1'b0;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  task automatic start_test(string name);
    $display("RUN  %s", name);
    test_errors = 0;
    memory_order.delete();
    lane_order.delete();
    decerr_tags.delete();
    b_refused = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, test_errors);
    end
  endtask

  // Bs of three IDs return in consecutive cycles while a DECERR answer waits on the same lane.
  // The answer that wins the release arbiter must not let a later B pass an earlier one.
  task automatic write_responses_in_memory_order();
    start_test("write_responses_in_memory_order");

    // Fill slots 0 to 3, the DECERR answer in slot 1 behind slot 0 of its ID
    allocate(5, 1'b1);
    allocate(5, 1'b0);
    allocate(7, 1'b1);
    allocate(8, 1'b1);
    repeat (3) @(negedge clk);

    // Return the Bs back to back, 8 before 7
    @(negedge clk);
    b_valid = 1'b1;
    b_id = `MAR_M_ID_W'(5);
    b_resp = `MAR_RESP_OKAY;
    memory_order.push_back(5);
    @(negedge clk);
    b_id = `MAR_M_ID_W'(8);
    memory_order.push_back(8);
    @(negedge clk);
    b_id = `MAR_M_ID_W'(7);
    memory_order.push_back(7);
    @(negedge clk);
    b_valid = 1'b0;
    repeat (20) @(negedge clk);

    // Compare the lane order of the memory's answers with the B order
    $display("  memory B order %p, lane 0 order %p", memory_order, lane_order);
    if (lane_order != memory_order) begin
      $display("  write responses left lane 0 out of memory order");
      test_errors++;
    end

    // Check that the Bs were taken as presented and that the DECERR answer left once
    if (b_refused != 0) begin
      $display("  BREADY low in %0d cycles with a B presented, so the Bs did not arrive back to back", b_refused);
      test_errors++;
    end
    if (decerr_tags.size() != 1 || decerr_tags[0] != 5) begin
      $display("  DECERR answers on lane 0 with tags %p, expected one with tag 5", decerr_tags);
      test_errors++;
    end
    end_test("write_responses_in_memory_order");
  endtask

  initial begin
    write_responses_in_memory_order();
    $display("wtab: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
