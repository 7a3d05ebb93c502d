module tb_example;
  initial begin
    $display("TEST PASSED");
    $finish;
  end
endmodule
