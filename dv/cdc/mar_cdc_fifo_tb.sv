// Asynchronous FIFO testbench

`timescale 1ps / 1ps

module mar_cdc_fifo_tb;

  localparam WIDTH = 32;
  localparam LONG_RESET = 1000;
  localparam WATCHDOG_CYCLES = 400000;

  // Clocks and raw resets
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  int wr_half = 1176;
  int rd_half = 1176;
  int rd_shift = 0;
  logic wr_raw_rst_n = 1'b0;
  logic rd_raw_rst_n = 1'b0;
  wire wr_rst_n;
  wire rd_rst_n;

  // Stimulus
  logic want_valid = 1'b0;
  logic want_ready = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  int wr_rate = 60;
  int rd_rate = 60;
  bit writing = 1'b0;
  bit reading = 1'b0;
  wire s_valid;
  wire s_ready;
  wire m_valid;
  wire m_ready;
  wire [WIDTH-1:0] m_data;
  wire wr_open;
  wire rd_open;

  // Reference model
  int next_seq = 0;
  int last_popped = -1;
  longint push_time[int];
  longint last_reset_end = 0;
  int resets_active = 0;
  int pops = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;

  // Closed-port tracking
  int wr_cycles_in_rd_reset = 0;
  int rd_cycles_in_wr_reset = 0;
  int closed_limit_wr = 8;
  int closed_limit_rd = 8;

  always #(wr_half) wr_clk = ~wr_clk;

  // Read clock, with a one-time shift to change its phase against the write clock
  initial begin
    forever begin
      #(rd_half + rd_shift);
      rd_shift = 0;
      rd_clk   = ~rd_clk;
    end
  end

  mar_rst_sync u_wr_rst (
      .clk(wr_clk),
      .rst_in_n(wr_raw_rst_n),
      .rst_out_n(wr_rst_n),
      .rst_ahead_n()
  );

  mar_rst_sync u_rd_rst (
      .clk(rd_clk),
      .rst_in_n(rd_raw_rst_n),
      .rst_out_n(rd_rst_n),
      .rst_ahead_n()
  );

  assign s_valid = wr_rst_n && want_valid;
  assign m_ready = rd_rst_n && want_ready;

  mar_cdc_fifo #(
      .WIDTH(WIDTH)
  ) dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_data  (wr_data),
      .wr_open (wr_open),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_data  (m_data),
      .rd_open (rd_open)
  );

  function automatic longint loss_limit();
    return (resets_active != 0) ? $time : last_reset_end;
  endfunction

  // Writer and its model
  always @(posedge wr_clk) begin
    if (s_valid && s_ready) begin
      if (wr_data != next_seq) begin
        $display("ERROR %0t: writer data %0d, expected %0d", $time, wr_data, next_seq);
        errors++;
      end
      push_time[next_seq] = $time;
      next_seq++;
    end

    // Keep an offered entry until it is taken, and offer one in the first cycle out of reset
    if (!wr_rst_n) begin
      want_valid <= writing;
      wr_data <= next_seq;
    end else if (!(s_valid && !s_ready)) begin
      want_valid <= writing && (($urandom % 100) < wr_rate);
      wr_data <= next_seq;
    end

    // Port must stay closed while the read domain is held in reset
    if (!rd_rst_n) begin
      wr_cycles_in_rd_reset++;
      if (wr_cycles_in_rd_reset > closed_limit_wr && s_ready) begin
        $display("ERROR %0t: write port open while read domain in reset", $time);
        errors++;
      end
    end else begin
      wr_cycles_in_rd_reset = 0;
    end
  end

  // Reader and its checks
  always @(posedge rd_clk) begin
    if (m_valid && m_ready) begin
      pops++;
      if (!push_time.exists(int'(m_data))) begin
        $display("ERROR %0t: popped %0d, never pushed", $time, m_data);
        errors++;
      end else if (int'(m_data) <= last_popped) begin
        $display("ERROR %0t: popped %0d after %0d, duplicate or reorder", $time, m_data,
                 last_popped);
        errors++;
      end else begin
        for (int k = last_popped + 1; k < int'(m_data); k++) begin
          if (push_time[k] >= loss_limit()) begin
            $display("ERROR %0t: entry %0d pushed at %0t after the last reset was lost", $time, k,
                     push_time[k]);
            errors++;
          end
        end
        last_popped = int'(m_data);
      end
    end

    if (!rd_rst_n) begin
      want_ready <= 1'b1;
    end else begin
      want_ready <= reading && (($urandom % 100) < rd_rate);
    end

    if (!wr_rst_n) begin
      rd_cycles_in_wr_reset++;
      if (rd_cycles_in_wr_reset > closed_limit_rd && m_valid) begin
        $display("ERROR %0t: read port valid while write domain in reset", $time);
        errors++;
      end
    end else begin
      rd_cycles_in_wr_reset = 0;
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge wr_clk);
    $display("ERROR: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  task automatic wr_cycles(input int count);
    repeat (count) @(posedge wr_clk);
  endtask

  task automatic rd_cycles(input int count);
    repeat (count) @(posedge rd_clk);
  endtask

  task automatic reset_write(input int cycles);
    @(negedge wr_clk);
    wr_raw_rst_n = 1'b0;
    resets_active++;
    wr_cycles(cycles);
    @(negedge wr_clk);
    wr_raw_rst_n = 1'b1;
    resets_active--;
    last_reset_end = $time;
  endtask

  // The write half learns of a read reset only through synchronizers, so an entry it accepts
  // within that delay after the reset asserts may still be dropped.
  task automatic reset_read(input int cycles);
    longint freeze_time;
    @(negedge rd_clk);
    rd_raw_rst_n = 1'b0;
    freeze_time  = $time + 2 * (5 * rd_half + 4 * wr_half);
    resets_active++;
    rd_cycles(cycles);
    @(negedge rd_clk);
    rd_raw_rst_n = 1'b1;
    resets_active--;
    last_reset_end = ($time > freeze_time) ? $time : freeze_time;
  endtask

  // Fill the FIFO by stalling the reader
  task automatic fill();
    reading = 1'b0;
    wr_cycles(24);
    if (next_seq - 1 == last_popped) begin
      $display("ERROR %0t: FIFO empty before the reset", $time);
      errors++;
    end
    reading = 1'b1;
  endtask

  // Stop writing and check that everything since the last reset comes out
  task automatic drain(input string name);
    writing = 1'b0;
    rd_rate = 100;
    wr_cycles(60);
    rd_cycles(60);
    for (int k = last_popped + 1; k < next_seq; k++) begin
      if (push_time[k] >= last_reset_end) begin
        $display("ERROR %0t: %s entry %0d pushed at %0t never popped", $time, name, k,
                 push_time[k]);
        errors++;
      end
    end
    last_popped = next_seq - 1;
  endtask

  task automatic finish_step(input string name, input int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors - start_errors);
    end
  endtask

  task automatic run_ratio(input int wr_h, input int rd_h, input string label);
    int start_errors;
    string name;
    wr_half = wr_h;
    rd_half = rd_h;
    rd_shift = $urandom % (2 * rd_h);
    closed_limit_wr = 6 + 2 * ((rd_h + wr_h - 1) / wr_h);
    closed_limit_rd = 6 + 2 * ((wr_h + rd_h - 1) / rd_h);
    $display("Clocks %s: write half period %0d ps, read half period %0d ps, read shifted %0d ps",
             label, wr_h, rd_h, rd_shift);

    // Random traffic
    start_errors = errors;
    name = {label, ".random_traffic"};
    writing = 1'b1;
    reading = 1'b1;
    wr_rate = 70;
    rd_rate = 50;
    wr_cycles(400);
    drain(name);
    finish_step(name, start_errors);

    // Write reset alone, FIFO non-empty
    for (int round = 0; round < 4; round++) begin
      start_errors = errors;
      name = $sformatf("%s.write_reset_%0d", label, round);
      writing = 1'b1;
      rd_rate = 40;
      fill();
      reset_write(1 + ($urandom % 30));
      wr_cycles(100 + ($urandom % 50));
      drain(name);
      finish_step(name, start_errors);
    end

    // Read reset alone, FIFO non-empty
    for (int round = 0; round < 4; round++) begin
      start_errors = errors;
      name = $sformatf("%s.read_reset_%0d", label, round);
      writing = 1'b1;
      rd_rate = 40;
      fill();
      reset_read(1 + ($urandom % 30));
      rd_cycles(100 + ($urandom % 50));
      drain(name);
      finish_step(name, start_errors);
    end

    // Long resets keep the other port closed
    start_errors = errors;
    name = {label, ".long_read_reset"};
    writing = 1'b1;
    rd_rate = 40;
    fill();
    reset_read(LONG_RESET);
    rd_cycles(100);
    drain(name);
    finish_step(name, start_errors);

    start_errors = errors;
    name = {label, ".long_write_reset"};
    writing = 1'b1;
    rd_rate = 40;
    fill();
    reset_write(LONG_RESET);
    wr_cycles(100);
    drain(name);
    finish_step(name, start_errors);

    // Overlapping resets
    start_errors = errors;
    name = {label, ".overlapping_resets"};
    writing = 1'b1;
    rd_rate = 40;
    fill();
    fork
      reset_write(5 + ($urandom % 40));
      begin
        wr_cycles($urandom % 10);
        reset_read(5 + ($urandom % 40));
      end
    join
    wr_cycles(150);
    drain(name);
    finish_step(name, start_errors);

    // Back-to-back resets of one side
    start_errors = errors;
    name = {label, ".repeated_read_resets"};
    writing = 1'b1;
    rd_rate = 60;
    fill();
    for (int round = 0; round < 6; round++) begin
      reset_read(1 + ($urandom % 4));
      rd_cycles($urandom % 6);
    end
    rd_cycles(100);
    drain(name);
    finish_step(name, start_errors);

    start_errors = errors;
    name = {label, ".repeated_write_resets"};
    writing = 1'b1;
    rd_rate = 60;
    fill();
    for (int round = 0; round < 6; round++) begin
      reset_write(1 + ($urandom % 4));
      wr_cycles($urandom % 6);
    end
    wr_cycles(100);
    drain(name);
    finish_step(name, start_errors);
  endtask

  initial begin
    int start_errors;
    $display("Asynchronous FIFO test starting");
    void'($urandom(7));

    // Power-on reset of both domains
    start_errors = errors;
    wr_cycles(20);
    rd_cycles(20);
    wr_raw_rst_n   = 1'b1;
    rd_raw_rst_n   = 1'b1;
    last_reset_end = $time;
    wr_cycles(40);
    if (!wr_open || !rd_open) begin
      $display("ERROR: FIFO not open after power-on reset");
      errors++;
    end
    finish_step("fifo.power_on_reset", start_errors);

    run_ratio(1176, 1176, "fifo.equal");
    run_ratio(1176, 1213, "fifo.near");
    run_ratio(1176, 3001, "fifo.slow_read");
    run_ratio(2950, 1176, "fifo.slow_write");
    run_ratio(1176, 6007, "fifo.very_slow_read");
    run_ratio(5003, 1187, "fifo.very_slow_write");

    // Every pop was checked against the model
    start_errors = errors;
    if (pops == 0) begin
      $display("ERROR: no entries popped");
      errors++;
    end
    finish_step("fifo.entries_popped", start_errors);

    $display("%0d entries pushed, %0d popped", next_seq, pops);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
