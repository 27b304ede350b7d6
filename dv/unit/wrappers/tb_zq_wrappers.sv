module tb_zq_wrappers;

  logic done_fifo, done_ram, done_rst;
  int errors_fifo, errors_ram, errors_rst;

  tb_zq_fifo #(
      .Standalone(1'b0)
  ) u_fifo (
      .done_o  (done_fifo),
      .errors_o(errors_fifo)
  );

  tb_zq_ram #(
      .Standalone(1'b0)
  ) u_ram (
      .done_o  (done_ram),
      .errors_o(errors_ram)
  );

  tb_zq_reset_sync #(
      .Standalone(1'b0)
  ) u_reset_sync (
      .done_o  (done_rst),
      .errors_o(errors_rst)
  );

  initial begin
    wait (done_fifo === 1'b1 && done_ram === 1'b1 && done_rst === 1'b1);
    if (errors_fifo + errors_ram + errors_rst != 0) begin
      $fatal(1, "tb_zq_wrappers: FAILED, %0d errors (fifo %0d, ram %0d, reset_sync %0d)",
             errors_fifo + errors_ram + errors_rst, errors_fifo, errors_ram, errors_rst);
    end
    $display("tb_zq_wrappers: PASSED");
    $display("3 passed, 0 failed");
    $finish;
  end

endmodule
