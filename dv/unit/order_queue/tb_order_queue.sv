// Order queue unit testbench

module qps_tb_order_queue;
  import qps_pkg::*;

  localparam int unsigned ENVS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  int   seed;
  int   passed   [ENVS];
  int   failed   [ENVS];
  bit   finished [ENVS];

  always #1 clk = ~clk;

  qps_tb_order_queue_env #(
      .CFG (QPS_CFG_STORAGE),
      .PORT(0),
      .NAME("storage")
  ) u_storage_up (
      .clk(clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .finished(finished[0])
  );

  qps_tb_order_queue_env #(
      .CFG (QPS_CFG_STORAGE),
      .PORT(1),
      .NAME("storage")
  ) u_storage_down (
      .clk(clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .finished(finished[1])
  );

  qps_tb_order_queue_env #(
      .CFG (QPS_CFG_ACCEL),
      .PORT(0),
      .NAME("accel")
  ) u_accel_up (
      .clk(clk),
      .passed(passed[2]),
      .failed(failed[2]),
      .finished(finished[2])
  );

  qps_tb_order_queue_env #(
      .CFG (QPS_CFG_ACCEL),
      .PORT(2),
      .NAME("accel")
  ) u_accel_down (
      .clk(clk),
      .passed(passed[3]),
      .failed(failed[3]),
      .finished(finished[3])
  );

  initial begin
    automatic int cycles = 0;
    automatic int total_passed = 0;
    automatic int total_failed = 0;
    automatic bit all_done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("order_queue: seed %0d", seed);
    while (!all_done && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
      all_done = 1'b1;
      for (int i = 0; i < ENVS; i++) if (!finished[i]) all_done = 1'b0;
    end
    for (int i = 0; i < ENVS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    if (!all_done) begin
      $display("order_queue: watchdog fired after %0d cycles", cycles);
      $display("order_queue: %0d passed, %0d failed", total_passed, total_failed + 1);
      $fatal(1, "order_queue: watchdog");
    end
    $display("order_queue: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "order_queue: failures");
    $finish;
  end

endmodule
