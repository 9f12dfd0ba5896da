// Register header check

module tb_regs;

  import "DPI-C" function int regs_header_check(output int passed);

  initial begin
    int passed;
    int failed;
    $display("tb_regs: comparing the C register header with the register table");
    failed = regs_header_check(passed);
    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs failed");
    $finish;
  end

endmodule
