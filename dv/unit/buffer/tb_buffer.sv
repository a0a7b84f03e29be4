// Line buffer unit testbench

module qps_tb_buffer;
  import qps_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  int   seed;
  int   passed     [2];
  int   failed     [2];
  bit   finished   [2];

  always #1 clk = ~clk;

  qps_tb_buffer_env #(
      .CFG (QPS_CFG_STORAGE),
      .NAME("storage")
  ) u_storage (
      .clk(clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .finished(finished[0])
  );

  qps_tb_buffer_env #(
      .CFG (QPS_CFG_ACCEL),
      .NAME("accel")
  ) u_accel (
      .clk(clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .finished(finished[1])
  );

  initial begin
    automatic int cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("buffer: seed %0d", seed);
    while (!(finished[0] && finished[1]) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (!(finished[0] && finished[1])) begin
      $display("buffer: watchdog fired after %0d cycles", cycles);
      $display("buffer: %0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1] + 1);
      $fatal(1, "buffer: watchdog");
    end
    $display("buffer: storage %0d passed, %0d failed; accel %0d passed, %0d failed", passed[0],
             failed[0], passed[1], failed[1]);
    $display("buffer: %0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] > 0) $fatal(1, "buffer: failures");
    $finish;
  end

endmodule
