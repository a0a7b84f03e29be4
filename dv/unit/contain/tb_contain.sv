// Containment unit testbench

module qps_tb_contain;

  import qps_pkg::*;

  localparam int unsigned WATCHDOG = 200000;

  logic        clk;
  int unsigned seed;
  logic        storage_done;
  logic        accel_done;
  int unsigned storage_passed;
  int unsigned storage_failed;
  int unsigned accel_passed;
  int unsigned accel_failed;

  qps_tb_contain_env #(
      .CFG (QPS_CFG_STORAGE),
      .NAME("storage")
  ) u_storage (
      .clk(clk),
      .seed(seed),
      .done(storage_done),
      .passed(storage_passed),
      .failed(storage_failed)
  );

  qps_tb_contain_env #(
      .CFG (QPS_CFG_ACCEL),
      .NAME("accel")
  ) u_accel (
      .clk(clk),
      .seed(seed),
      .done(accel_done),
      .passed(accel_passed),
      .failed(accel_failed)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Seed the run and wait for both builds
  initial begin
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("contain: seed %0d", seed);
    cycles = 0;
    @(posedge clk);
    while (!(storage_done && accel_done)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("contain: %0d passed, %0d failed", storage_passed + accel_passed,
                 storage_failed + accel_failed + 1);
        $fatal(1, "contain: watchdog fired after %0d cycles", cycles);
      end
    end
    $display("contain: %0d passed, %0d failed", storage_passed + accel_passed,
             storage_failed + accel_failed);
    if (storage_failed + accel_failed > 0) $fatal(1, "contain: checks failed");
    $finish;
  end

endmodule
