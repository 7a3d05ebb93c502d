// Counts the drop events of ingest and the spectra it drops on arrival, for the testbench classes.
module izs_tb_ingest_probe (
    input logic clk,
    input logic rst_n,
    input logic ev_dropped,
    input logic arrival_drop
);
  import izs_tb_pkg::*;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ev_dropped === 1'b1) drop_events++;
    if (rst_n === 1'b1 && arrival_drop === 1'b1) drop_arrivals++;
  end
endmodule

bind izs_ingest izs_tb_ingest_probe u_tb_ingest_probe (
    .clk(clk),
    .rst_n(rst_n),
    .ev_dropped(ev_dropped),
    .arrival_drop(arrival_drop_reg)
);
