// Top-level testbench of the single-pulse search engine.
`timescale 1ns / 1ps
`ifndef IZS_TB_MAX_BEAMS
`define IZS_TB_MAX_BEAMS 8
`endif

module tb_top;
  import izs_tb_pkg::*;

  localparam int MaxBeams = `IZS_TB_MAX_BEAMS;

  logic clk = 0;
  always #1.0415 clk = ~clk;

  izs_rst_if rif (clk);
  izs_spec_if sif (clk);
  izs_cand_if cif (clk);
  izs_apb_if pif (clk);
  izs_axi_if aif (clk);

  izs_top #(
      .MAX_BEAMS(MaxBeams)
  ) u_dut (
      .clk(clk),
      .rst_n(rif.rst_n),
      .s_axis_spec_tvalid(sif.tvalid),
      .s_axis_spec_tready(sif.tready),
      .s_axis_spec_tlast(sif.tlast),
      .s_axis_spec_tdata(sif.tdata),
      .s_axis_spec_tuser(sif.tuser),
      .m_axi_awid(aif.awid),
      .m_axi_awaddr(aif.awaddr),
      .m_axi_awlen(aif.awlen),
      .m_axi_awsize(aif.awsize),
      .m_axi_awburst(aif.awburst),
      .m_axi_awcache(aif.awcache),
      .m_axi_awprot(aif.awprot),
      .m_axi_awvalid(aif.awvalid),
      .m_axi_awready(aif.awready),
      .m_axi_wdata(aif.wdata),
      .m_axi_wstrb(aif.wstrb),
      .m_axi_wlast(aif.wlast),
      .m_axi_wvalid(aif.wvalid),
      .m_axi_wready(aif.wready),
      .m_axi_bid(aif.bid),
      .m_axi_bresp(aif.bresp),
      .m_axi_bvalid(aif.bvalid),
      .m_axi_bready(aif.bready),
      .m_axi_arid(aif.arid),
      .m_axi_araddr(aif.araddr),
      .m_axi_arlen(aif.arlen),
      .m_axi_arsize(aif.arsize),
      .m_axi_arburst(aif.arburst),
      .m_axi_arcache(aif.arcache),
      .m_axi_arprot(aif.arprot),
      .m_axi_arvalid(aif.arvalid),
      .m_axi_arready(aif.arready),
      .m_axi_rid(aif.rid),
      .m_axi_rdata(aif.rdata),
      .m_axi_rresp(aif.rresp),
      .m_axi_rlast(aif.rlast),
      .m_axi_rvalid(aif.rvalid),
      .m_axi_rready(aif.rready),
      .m_axis_cand_tvalid(cif.tvalid),
      .m_axis_cand_tready(cif.tready),
      .m_axis_cand_tdata(cif.tdata),
      .m_axis_cand_tlast(cif.tlast),
      .s_apb_psel(pif.psel),
      .s_apb_penable(pif.penable),
      .s_apb_pwrite(pif.pwrite),
      .s_apb_paddr(pif.paddr),
      .s_apb_pwdata(pif.pwdata),
      .s_apb_pstrb(pif.pstrb),
      .s_apb_pprot(pif.pprot),
      .s_apb_prdata(pif.prdata),
      .s_apb_pready(pif.pready),
      .s_apb_pslverr(pif.pslverr),
      .irq(rif.irq)
  );

  // RESET BEHAVIOUR AT THE PORTS
  a_quiet_in_reset :
  assert property (@(posedge clk) rif.rst_n === 1'b0 |->
                   sif.tready === 1'b0 && pif.pready === 1'b0 && aif.awvalid === 1'b0 &&
                   aif.wvalid === 1'b0 && aif.arvalid === 1'b0 && cif.tvalid === 1'b0)
  else begin
    izs_check_pkg::failures++;
    $error("in reset at %0t: TREADY %b PREADY %b AWVALID %b WVALID %b ARVALID %b TVALID %b", $time,
           $sampled(sif.tready), $sampled(pif.pready), $sampled(aif.awvalid),
           $sampled(aif.wvalid), $sampled(aif.arvalid), $sampled(cif.tvalid));
  end
  a_ready_outside_reset :
  assert property (@(posedge clk) rif.rst_n === 1'b1 |-> sif.tready === 1'b1)
  else begin
    izs_check_pkg::failures++;
    $error("spectrum TREADY low outside reset");
  end
  a_known_after_reset :
  assert property (@(posedge clk) rif.rst_n === 1'b1 |->
                   !$isunknown({sif.tready, pif.pready, aif.awvalid, aif.wvalid, aif.arvalid,
                                aif.bready, aif.rready, cif.tvalid}))
  else begin
    izs_check_pkg::failures++;
    $error("control output unknown after reset");
  end

  initial begin
    izs_tb_env env;
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(rif, sif, pif, cif, aif, MaxBeams);
    env.seed = seed;
    env.run();

    // VERDICT
    // Checker failures count with the testbench's own, so that the closing line agrees with
    // the exit status.
    if (env.errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $error("TEST FAILED: %s with %0d failures (%0d testbench errors, %0d assertion failures)",
             env.test, env.errors + izs_check_pkg::failures, env.errors, izs_check_pkg::failures);
    $finish;
  end
endmodule
