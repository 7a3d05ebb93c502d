// Bound checker of izs_regs: APB completer protocol, activation and table bank safety.

module izs_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic timed_scalar,   // mapped scalar register
    input logic timed_table,    // table entry, or a CMD write
    input logic activate,
    input logic tbl_busy,
    input logic pending_reg,
    input logic running_reg,
    input logic stopping_reg,
    input logic cfg_activate,
    input logic ing_boundary
);

  // APB COMPLETER
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else begin
    izs_check_pkg::failures++;
    $error("%m: PREADY outside an access phase");
  end
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: PREADY high for two cycles");
  end
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: PSLVERR without PREADY");
  end
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: PREADY high with rst_n low");
  end

  // WAIT STATES
  logic waited_reg;
  logic [1:0] free_waits_reg;  // wait states with TABLE_BUSY low

  always_ff @(posedge clk) begin
    if (!rst_n || !(s_apb_psel && s_apb_penable) || s_apb_pready) begin
      waited_reg <= 1'b0;
      free_waits_reg <= 2'd0;
    end else begin
      waited_reg <= 1'b1;
      if (!tbl_busy && free_waits_reg != 2'd3) free_waits_reg <= free_waits_reg + 2'd1;
    end
  end

  a_scalar_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready && timed_scalar |-> !waited_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: scalar register access with more than one wait state");
  end
  a_table_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready && timed_table && !tbl_busy |->
      free_waits_reg < 2'd2)
  else begin
    izs_check_pkg::failures++;
    $error("%m: table access with more than two wait states while the tables are free");
  end

  // ACTIVATION
  // A swap while the shadow bank is being refilled would activate a half-copied table.
  a_no_swap_in_refill :
  assert property (@(posedge clk) disable iff (!rst_n) activate |-> !tbl_busy)
  else begin
    izs_check_pkg::failures++;
    $error("%m: bank swap during a refill or clear");
  end
  a_pending_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg |-> !tbl_busy)
  else begin
    izs_check_pkg::failures++;
    $error("%m: commit pending during a refill or clear");
  end
  a_activate_pending :
  assert property (@(posedge clk) disable iff (!rst_n) activate |-> pending_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: activation without a pending commit");
  end
  a_running_needs_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) activate && running_reg |-> ing_boundary)
  else begin
    izs_check_pkg::failures++;
    $error("%m: activation while running, off a block boundary");
  end
  a_activate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) activate |=> cfg_activate)
  else begin
    izs_check_pkg::failures++;
    $error("%m: activation not passed on in the next cycle");
  end
  a_stopping_running :
  assert property (@(posedge clk) disable iff (!rst_n) stopping_reg |-> running_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: STOPPING while not running");
  end

endmodule

bind izs_regs izs_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .timed_scalar(in_regs && (is_cnt || reg_word <= 6'h0D) && reg_word != 6'h07 &&
                  !(is_cmd && s_apb_pwrite)),
    .timed_table(is_table || (is_cmd && s_apb_pwrite)),
    .activate(activate),
    .tbl_busy(tbl_busy),
    .pending_reg(pending_reg),
    .running_reg(running_reg),
    .stopping_reg(stopping_reg),
    .cfg_activate(cfg_activate),
    .ing_boundary(ing_boundary)
);
