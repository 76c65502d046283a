// SECDED code testbench

`timescale 1ns / 1ps

module mar_ecc_tb;

  logic start_control = 1'b0;
  logic start_data = 1'b0;
  logic start_reverse = 1'b0;
  logic start_short = 1'b0;
  logic done_control;
  logic done_data;
  logic done_reverse;
  logic done_short;
  int   passed_control;
  int   passed_data;
  int   passed_reverse;
  int   passed_short;
  int   failed_control;
  int   failed_data;
  int   failed_reverse;
  int   failed_short;

  // Control code over the link control fields
  mar_ecc_code_tb #(
      .DATA_W(41),
      .CHECK_W(7),
      .NAME("ecc41")
  ) u_control (
      .start (start_control),
      .done  (done_control),
      .passed(passed_control),
      .failed(failed_control)
  );

  // Data code over the payload
  mar_ecc_code_tb #(
      .DATA_W(256),
      .CHECK_W(10),
      .NAME("ecc256"),
      .CLEAN_WORDS(1000),
      .SINGLE_WORDS(48),
      .DOUBLE_EXHAUSTIVE(1'b0),
      .DOUBLE_SAMPLES(25000)
  ) u_data (
      .start (start_data),
      .done  (done_data),
      .passed(passed_data),
      .failed(failed_data)
  );

  // Reverse code over credits, acknowledgement, request and congestion
  mar_ecc_code_tb #(
      .DATA_W(27),
      .CHECK_W(7),
      .NAME("ecc27")
  ) u_reverse (
      .start (start_reverse),
      .done  (done_reverse),
      .passed(passed_reverse),
      .failed(failed_reverse)
  );

  // Full-length code, where no syndrome lies past the last position
  mar_ecc_code_tb #(
      .DATA_W(26),
      .CHECK_W(6),
      .NAME("ecc26")
  ) u_short (
      .start (start_short),
      .done  (done_short),
      .passed(passed_short),
      .failed(failed_short)
  );

  initial begin
    int passed;
    int failed;
    void'($urandom(1));

    // Run the sizes one after another
    start_control = 1'b1;
    wait (done_control);
    start_data = 1'b1;
    wait (done_data);
    start_reverse = 1'b1;
    wait (done_reverse);
    start_short = 1'b1;
    wait (done_short);

    passed = passed_control + passed_data + passed_reverse + passed_short;
    failed = failed_control + failed_data + failed_reverse + failed_short;
    $display("ecc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
