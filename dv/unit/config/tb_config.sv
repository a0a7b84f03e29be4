// Configuration unit testbench

module qps_tb_config;

  import qps_pkg::*;

  localparam int unsigned ACCESSES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 1500000;

  logic clk;
  logic storage_done;
  logic accel_done;
  int unsigned storage_passed;
  int unsigned storage_failed;
  int unsigned accel_passed;
  int unsigned accel_failed;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("config: seed %0d, %0d accesses per build", seed, ACCESSES);
  end

  qps_tb_config_env #(
      .CFG(QPS_CFG_STORAGE),
      .NAME("storage"),
      .ACCESSES(ACCESSES)
  ) u_storage (
      .clk(clk),
      .done(storage_done),
      .passed(storage_passed),
      .failed(storage_failed)
  );

  qps_tb_config_env #(
      .CFG(QPS_CFG_ACCEL),
      .NAME("accel"),
      .ACCESSES(ACCESSES)
  ) u_accel (
      .clk(clk),
      .done(accel_done),
      .passed(accel_passed),
      .failed(accel_failed)
  );

  // Report when both builds are done
  initial begin
    int unsigned passed;
    int unsigned failed;
    @(posedge clk);
    wait (storage_done === 1'b1 && accel_done === 1'b1);
    passed = storage_passed + accel_passed;
    failed = storage_failed + accel_failed;
    $display("config: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "config: failures");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("config: %0d passed, %0d failed", storage_passed + accel_passed,
             storage_failed + accel_failed + 1);
    $fatal(1, "config: watchdog");
  end

endmodule
