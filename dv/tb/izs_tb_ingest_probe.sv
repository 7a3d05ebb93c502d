// Counts the drop events of ingest for the testbench classes.
module izs_tb_ingest_probe (
    input logic clk,
    input logic rst_n,
    input logic ev_dropped
);
  import izs_tb_pkg::*;

  always @(posedge clk) if (rst_n === 1'b1 && ev_dropped === 1'b1) drop_events++;
endmodule

bind izs_ingest izs_tb_ingest_probe u_tb_ingest_probe (
    .clk(clk),
    .rst_n(rst_n),
    .ev_dropped(ev_dropped)
);
