// Checks the testbench's AXI memory against a simple manager.
`timescale 1ns / 1ps
module izs_tb_axi_selftest;
  import izs_tb_pkg::*;

  logic clk = 0;
  always #1.0415 clk = ~clk;

  izs_axi_if aif (clk);
  izs_rst_if rif (clk);

  izs_tb_axi_mem mem;
  int errors = 0;
  int seed;
  bit [255:0] golden[bit [34:0]];
  bit [39:0] write_addr[$];

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s", msg);
  endtask

  // WRITES
  // Bursts of 16 beats at 512-byte aligned addresses; data sometimes goes ahead of the address.
  task automatic writes(int count);
    for (int n = 0; n < count; n++) begin
      automatic bit [39:0] addr = {$urandom_range(0, 255), 23'($urandom)} & ~40'h1FF;
      automatic bit early = $urandom_range(0, 3) == 0;
      bit [255:0] beats[16];
      for (int i = 0; i < 16; i++) beats[i] = {8{$urandom}};
      fork
        begin
          if (early) repeat (20) @(posedge clk);
          @(negedge clk);
          aif.awvalid = 1;
          aif.awid = 0;
          aif.awaddr = addr;
          aif.awlen = 15;
          aif.awsize = 5;
          aif.awburst = 1;
          aif.awcache = 4'b0011;
          aif.awprot = 0;
          do @(posedge clk); while (aif.awready !== 1);
          @(negedge clk);
          aif.awvalid = 0;
        end
        begin
          for (int i = 0; i < 16; i++) begin
            @(negedge clk);
            aif.wvalid = 1;
            aif.wdata = beats[i];
            aif.wstrb = '1;
            aif.wlast = i == 15;
            do @(posedge clk); while (aif.wready !== 1);
          end
          @(negedge clk);
          aif.wvalid = 0;
        end
      join
      foreach (beats[i]) golden[(addr+32*i)>>5] = beats[i];
      write_addr.push_back(addr);
    end
  endtask

  int b_count = 0;
  always @(posedge clk) if (rif.rst_n === 1 && aif.bvalid === 1 && aif.bready === 1) b_count++;

  // READS
  bit [255:0] got[int][$];
  bit [39:0] read_addr[int];
  int read_done = 0;
  int interleaved = 0;
  int err_seen = 0;
  int last_rid = -1;
  bit mid_burst = 0;

  always @(posedge clk)
    if (rif.rst_n === 1 && aif.rvalid === 1 && aif.rready === 1) begin
      if (mid_burst && aif.rid != last_rid) interleaved++;
      got[aif.rid].push_back(aif.rdata);
      if (aif.rresp != 0) err_seen++;
      mid_burst = !aif.rlast;
      last_rid = aif.rid;
      if (aif.rlast) begin
        automatic int id = aif.rid;
        automatic bit [39:0] a = read_addr[id];
        automatic bit error_burst = a == write_addr[0];
        if (got[id].size() != 16) fail($sformatf("ID %0d returned %0d beats", id, got[id].size()));
        if (!error_burst)
          for (int i = 0; i < got[id].size(); i++)
            if (got[id][i] != golden[(a+32*i)>>5]) fail($sformatf("ID %0d beat %0d data differs", id, i));
        got[id].delete();
        read_addr.delete(id);
        read_done++;
      end
    end

  task automatic reads(int count);
    for (int n = 0; n < count; n++) begin
      int id;
      do begin
        id = $urandom_range(0, 31);
        if (read_addr.exists(id)) @(posedge clk);
      end while (read_addr.exists(id));
      read_addr[id] = write_addr[$urandom_range(0, write_addr.size() - 1)];
      if (n == 5) read_addr[id] = write_addr[0];
      @(negedge clk);
      aif.arvalid = 1;
      aif.arid = 6'(id);
      aif.araddr = read_addr[id];
      aif.arlen = 15;
      aif.arsize = 5;
      aif.arburst = 1;
      aif.arcache = 4'b0011;
      aif.arprot = 0;
      do @(posedge clk); while (aif.arready !== 1);
      @(negedge clk);
      aif.arvalid = 0;
    end
  endtask

  initial begin
    izs_tb_err_rule rule;
    rule = new();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    mem = new(aif, rif);
    mem.latency = 60;
    mem.jitter = 40;
    rif.rst_n = 0;
    aif.awvalid = 0;
    aif.wvalid = 0;
    aif.arvalid = 0;
    aif.bready = 1;
    aif.rready = 1;
    fork
      mem.run();
    join_none
    repeat (5) @(negedge clk);
    rif.rst_n = 1;
    writes(40);
    wait (b_count == 40);
    rule.lo = write_addr[0];
    rule.hi = write_addr[0] + 511;
    mem.rules.push_back(rule);
    fork
      reads(200);
      forever begin
        @(negedge clk);
        aif.rready = $urandom_range(0, 3) != 0;
      end
    join_any
    wait (read_done == 200);
    if (interleaved == 0) fail("read data of different IDs never interleaved");
    if (err_seen == 0 || rule.hits != 1) fail($sformatf("error rule hit %0d times", rule.hits));
    errors += mem.errors;
    $display("memory self-test: %0d reads, %0d interleavings, %0d error beats, most outstanding %0d",
             read_done, interleaved, err_seen, mem.max_outstanding);
    if (errors == 0) $display("TEST PASSED");
    else $error("memory self-test failed");
    $finish;
  end
endmodule
