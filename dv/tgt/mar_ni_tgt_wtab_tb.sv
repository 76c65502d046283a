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

  // Reference model of the answer order, one record per accepted write
  typedef struct {
    int  id;
    int  tag;
    bit  lane;
    bit  memory;
    int  resp;
    int  answer_cycle;
    int  rank;
    bit  waiting;
  } write_t;

  // One step of a schedule: a write taken, or a B presented, in a given cycle
  typedef struct {
    int  cycle;
    bit  is_b;
    bit  memory;
    int  id;
    bit  lane;
    int  resp;
  } step_t;

  write_t model[$];
  int sent_tag[2][$];
  int sent_resp[2][$];
  int cycle;
  int next_tag;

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

  // Count cycles and record every response that leaves either lane
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && flit_valid[0]) begin
      sent_tag[0].push_back(int'(flit0_data[`MAR_H_TAG]));
      sent_resp[0].push_back(int'(flit0_data[`MAR_H_RESP]));
    end
    if (rst_n && flit_valid[1]) begin
      sent_tag[1].push_back(int'(flit1_data[`MAR_H_TAG]));
      sent_resp[1].push_back(int'(flit1_data[`MAR_H_RESP]));
    end
  end

  // Note each write and each answer in the model. A B and a generated answer
  // both take their place in the cycle after their handshake, the B first.
  always @(posedge clk) begin
    if (rst_n && alloc_valid) begin
      write_t entry;
      entry.id = int'(alloc_id);
      entry.tag = int'(alloc_head[`MAR_H_TAG]);
      entry.lane = alloc_head[`MAR_H_LANE];
      entry.memory = alloc_memory;
      entry.resp = alloc_memory ? -1 : int'(alloc_resp);
      entry.answer_cycle = alloc_memory ? -1 : cycle + 1;
      entry.rank = 1;
      entry.waiting = 1'b0;
      model.push_back(entry);
    end
    if (rst_n && b_valid && b_ready) begin
      int found;
      found = -1;
      foreach (model[index]) begin
        if (found < 0 && model[index].memory && model[index].answer_cycle < 0 && model[index].id == int'(b_id)) begin
          found = index;
        end
      end
      if (found < 0) begin
        $display("  B of ID %0d with no write waiting for it in the model", b_id);
        test_errors++;
      end else begin
        model[found].answer_cycle = cycle + 1;
        model[found].rank = 0;
        model[found].resp = int'(b_resp);
      end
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
    model.delete();
    for (int lane = 0; lane < 2; lane++) begin
      sent_tag[lane].delete();
      sent_resp[lane].delete();
    end
    next_tag = 100;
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

  // Drive a schedule, one cycle per step index, with at most one write and one B a cycle
  task automatic run_schedule(step_t steps[$]);
    int last;
    last = 0;
    foreach (steps[index]) if (steps[index].cycle > last) last = steps[index].cycle;
    for (int now = 0; now <= last; now++) begin
      @(negedge clk);
      alloc_valid = 1'b0;
      b_valid = 1'b0;
      foreach (steps[index]) begin
        if (steps[index].cycle != now) continue;
        if (steps[index].is_b) begin
          b_valid = 1'b1;
          b_id = `MAR_M_ID_W'(steps[index].id);
          b_resp = `MAR_RESP_W'(steps[index].resp);
        end else begin
          if (!alloc_ready[steps[index].lane]) begin
            $display("  no room on lane %0d for ID %0d", steps[index].lane, steps[index].id);
            test_errors++;
          end
          alloc_valid = 1'b1;
          alloc_memory = steps[index].memory;
          alloc_resp = `MAR_RESP_DECERR;
          alloc_id = `MAR_M_ID_W'(steps[index].id);
          alloc_head = '0;
          alloc_head[`MAR_H_TAG] = `MAR_TAG_W'(next_tag);
          alloc_head[`MAR_H_LANE] = steps[index].lane;
          next_tag++;
        end
      end
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    b_valid = 1'b0;
  endtask

  function automatic step_t write_step(int at, int id, bit lane, bit memory);
    step_t step;
    step.cycle = at;
    step.is_b = 1'b0;
    step.memory = memory;
    step.id = id;
    step.lane = lane;
    step.resp = 0;
    return step;
  endfunction

  function automatic step_t b_step(int at, int id, int resp);
    step_t step;
    step.cycle = at;
    step.is_b = 1'b1;
    step.memory = 1'b1;
    step.id = id;
    step.lane = 1'b0;
    step.resp = resp;
    return step;
  endfunction

  // Compare each lane with the model. An answer that waited for an older write of
  // its ID has no fixed place across IDs, so it is only checked to follow that write.
  task automatic check_lanes();
    for (int lane = 0; lane < 2; lane++) begin
      write_t expected[$];
      int seen[int];
      int actual_tags[$];
      int expected_tags[$];

      // Mark the waiting answers and sort the rest by answer cycle, B first
      foreach (model[index]) begin
        if (model[index].lane != lane) continue;
        if (model[index].answer_cycle < 0) begin
          $display("  lane %0d: write tag %0d never answered in the model", lane, model[index].tag);
          test_errors++;
          continue;
        end
        for (int older = 0; older < index; older++) begin
          if (model[older].id == model[index].id &&
              (model[older].answer_cycle < 0 || model[older].answer_cycle >= model[index].answer_cycle)) begin
            model[index].waiting = 1'b1;
          end
        end
        expected.push_back(model[index]);
      end
      expected.sort() with (item.answer_cycle * 2 + item.rank);

      // Check the count, the response of each tag and that each leaves once
      if (sent_tag[lane].size() != expected.size()) begin
        $display("  lane %0d sent %0d responses, expected %0d", lane, sent_tag[lane].size(), expected.size());
        test_errors++;
      end
      foreach (sent_tag[lane][index]) begin
        int tag;
        tag = sent_tag[lane][index];
        if (seen.exists(tag)) begin
          $display("  lane %0d sent tag %0d twice", lane, tag);
          test_errors++;
        end
        seen[tag] = index;
        foreach (expected[want]) begin
          if (expected[want].tag == tag && expected[want].resp != sent_resp[lane][index]) begin
            $display("  lane %0d tag %0d resp %0d, expected %0d", lane, tag, sent_resp[lane][index],
                     expected[want].resp);
            test_errors++;
          end
        end
      end

      // Compare the order of the answers with a fixed place
      foreach (expected[index]) if (!expected[index].waiting) expected_tags.push_back(expected[index].tag);
      foreach (sent_tag[lane][index]) begin
        foreach (expected[want]) begin
          if (expected[want].tag == sent_tag[lane][index] && !expected[want].waiting) begin
            actual_tags.push_back(sent_tag[lane][index]);
          end
        end
      end
      $display("  lane %0d expected order %p, sent %p", lane, expected_tags, actual_tags);
      if (actual_tags != expected_tags) begin
        $display("  lane %0d left its answer order", lane);
        test_errors++;
      end

      // Check that every ID leaves in AW order
      foreach (expected[index]) begin
        foreach (expected[older]) begin
          if (expected[older].id == expected[index].id && expected[older].tag < expected[index].tag &&
              seen.exists(expected[older].tag) && seen.exists(expected[index].tag) &&
              seen[expected[older].tag] > seen[expected[index].tag]) begin
            $display("  lane %0d sent tag %0d before tag %0d of the same ID", lane, expected[index].tag,
                     expected[older].tag);
            test_errors++;
          end
        end
      end
    end
  endtask

  // A B of another ID and a DECERR answer take their place in the same cycle
  task automatic decerr_and_b_same_cycle();
    step_t steps[$];
    start_test("decerr_and_b_same_cycle");

    // Two memory writes, then the B of the second in the cycle the DECERR write is taken
    steps.push_back(write_step(0, 3, 1'b0, 1'b1));
    steps.push_back(write_step(1, 4, 1'b0, 1'b1));
    steps.push_back(write_step(6, 9, 1'b0, 1'b0));
    steps.push_back(b_step(6, 4, `MAR_RESP_OKAY));
    steps.push_back(b_step(9, 3, `MAR_RESP_SLVERR));
    run_schedule(steps);
    repeat (20) @(negedge clk);

    check_lanes();
    if (b_refused != 0) begin
      $display("  BREADY low in %0d cycles with a B presented", b_refused);
      test_errors++;
    end
    end_test("decerr_and_b_same_cycle");
  endtask

  // DECERR answers and Bs of other IDs interleave over several cycles on both lanes
  task automatic decerr_between_memory_bs();
    step_t steps[$];
    start_test("decerr_between_memory_bs");

    // Six memory writes, four on lane 0 and two on lane 1
    steps.push_back(write_step(0, 1, 1'b0, 1'b1));
    steps.push_back(write_step(1, 2, 1'b0, 1'b1));
    steps.push_back(write_step(2, 3, 1'b0, 1'b1));
    steps.push_back(write_step(3, 4, 1'b0, 1'b1));
    steps.push_back(write_step(4, 5, 1'b1, 1'b1));
    steps.push_back(write_step(5, 6, 1'b1, 1'b1));

    // Bs out of AW order, with DECERR writes taken before, with and after them
    steps.push_back(b_step(8, 3, `MAR_RESP_OKAY));
    steps.push_back(write_step(8, 20, 1'b0, 1'b0));
    steps.push_back(write_step(9, 21, 1'b0, 1'b0));
    steps.push_back(b_step(9, 6, `MAR_RESP_OKAY));
    steps.push_back(b_step(10, 1, `MAR_RESP_SLVERR));
    steps.push_back(write_step(10, 22, 1'b1, 1'b0));
    steps.push_back(b_step(11, 4, `MAR_RESP_OKAY));
    steps.push_back(write_step(12, 23, 1'b0, 1'b0));
    steps.push_back(b_step(13, 2, `MAR_RESP_OKAY));
    steps.push_back(write_step(13, 24, 1'b0, 1'b0));
    steps.push_back(b_step(14, 5, `MAR_RESP_OKAY));
    steps.push_back(write_step(14, 25, 1'b1, 1'b0));
    run_schedule(steps);
    repeat (30) @(negedge clk);

    check_lanes();
    if (b_refused != 0) begin
      $display("  BREADY low in %0d cycles with a B presented", b_refused);
      test_errors++;
    end
    end_test("decerr_between_memory_bs");
  endtask

  initial begin
    write_responses_in_memory_order();
    decerr_and_b_same_cycle();
    decerr_between_memory_bs();
    $display("wtab: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
