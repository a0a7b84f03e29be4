// Ingress unit testbench

module qps_tb_ingress;
  import qps_pkg::*;

  localparam int unsigned WATCHDOG = 400000;

  logic clk;
  int unsigned seed;
  logic [2:0] done;
  int passed[3];
  int failed[3];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("ingress: seed %0d", seed);
  end

  // Storage build upstream (512-bit) and downstream (256-bit), accelerator downstream (512-bit)
  qps_tb_ingress_unit #(
      .CFG (QPS_CFG_STORAGE),
      .PORT(0),
      .NAME("storage port 0")
  ) u_storage_up (
      .clk(clk),
      .seed(seed),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  qps_tb_ingress_unit #(
      .CFG (QPS_CFG_STORAGE),
      .PORT(2),
      .NAME("storage port 2")
  ) u_storage_down (
      .clk(clk),
      .seed(seed),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  qps_tb_ingress_unit #(
      .CFG (QPS_CFG_ACCEL),
      .PORT(1),
      .NAME("accel port 1")
  ) u_accel_down (
      .clk(clk),
      .seed(seed),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Finish when every harness is done, or on the watchdog
  initial begin
    int cycles;
    int total_passed;
    int total_failed;
    cycles = 0;
    while (done != '1 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    total_passed = passed[0] + passed[1] + passed[2];
    total_failed = failed[0] + failed[1] + failed[2];
    if (done != '1) begin
      $display("ingress: watchdog after %0d cycles", cycles);
      total_failed++;
    end
    $display("ingress: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed > 0) $fatal(1, "ingress: failures");
    $finish;
  end

endmodule
