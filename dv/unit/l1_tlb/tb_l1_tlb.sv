// L1 TLB unit testbench

`include "dz_defs.vh"

module tb_l1_tlb;

  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  int random_count;
  int passed;
  int failed;
  string test_name;

  // Three builds: ITLB, DTLB, and a reduced one without hypervisor and Svnapot on two slices
  l1_tlb_bench #(
      .ENTRIES(32),
      .NAME("itlb"),
      .SEED_OFFSET(1)
  ) itlb (
      .clk(clk)
  );

  l1_tlb_bench #(
      .ENTRIES(48),
      .NAME("dtlb"),
      .SEED_OFFSET(2)
  ) dtlb (
      .clk(clk)
  );

  l1_tlb_bench #(
      .ENTRIES(16),
      .NUM_SLICES(2),
      .HYP_EN(0),
      .SVNAPOT_EN(0),
      .NAME("reduced"),
      .SEED_OFFSET(3)
  ) reduced (
      .clk(clk)
  );

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("random=%d", random_count)) random_count = 4000;
    if ($value$plusargs("test=%s", test_name)) begin
      $display("tb_l1_tlb: running %s", test_name);
      fork
        itlb.run_named(test_name, random_count);
        dtlb.run_named(test_name, random_count);
        reduced.run_named(test_name, random_count);
      join
    end else begin
      fork
        itlb.run_all(random_count);
        dtlb.run_all(random_count);
        reduced.run_all(random_count);
      join
    end
    $display("tb_l1_tlb: itlb hit latency %0d..%0d cycles, back-to-back hit rate %0.2f per cycle",
             itlb.hit_latency_min, itlb.hit_latency_max, itlb.back_to_back_rate);
    $display("tb_l1_tlb: dtlb hit latency %0d..%0d cycles, back-to-back hit rate %0.2f per cycle",
             dtlb.hit_latency_min, dtlb.hit_latency_max, dtlb.back_to_back_rate);
    passed = itlb.passed + dtlb.passed + reduced.passed;
    failed = itlb.failed + dtlb.failed + reduced.failed;
    $display("tb_l1_tlb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_l1_tlb: failures");
    $finish;
  end

  // Watchdog
  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("tb_l1_tlb: watchdog expired");
    $display("tb_l1_tlb: %0d passed, %0d failed", itlb.passed + dtlb.passed + reduced.passed,
             itlb.failed + dtlb.failed + reduced.failed + 1);
    $fatal(1, "tb_l1_tlb: hung");
  end

endmodule
