// Assertions on the corner-turn writer's write channels, block events and packing slots.
`include "izs_defs.vh"

module izs_wdma_chk #(
    parameter int MAX_BEAMS = 8,
    parameter int PACK_DEPTH = 1792,
    parameter int PACK_AW = 11,
    parameter int EVENT_W = 93,
    parameter int STREAMS = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic [       39:0] cfg_mem_base,
    input logic               t1_valid,
    input logic               t1_close,
    input logic [        5:0] t1_beam,
    input logic [        2:0] t1_pass,
    input logic [        5:0] m_axi_awid,
    input logic [       39:0] m_axi_awaddr,
    input logic [        7:0] m_axi_awlen,
    input logic [        2:0] m_axi_awsize,
    input logic [        1:0] m_axi_awburst,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic [      255:0] m_axi_wdata,
    input logic               m_axi_wlast,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic               m_axi_bvalid,
    input logic               m_axi_bready,
    input logic               wb_valid,
    input logic               wb_ready,
    input logic [EVENT_W-1:0] wb_word,
    input logic               cw_valid,
    input logic               cw_ready,
    input logic               cw_last,
    input logic [        2:0] cw_beat,
    input logic               pack_write,
    input logic               pack_read,
    input logic [PACK_AW-1:0] pack_write_addr,
    input logic [PACK_AW-1:0] pack_read_addr,
    input logic               t1_ready,
    input logic               cwerr_valid,
    input logic               ev_wr_err,
    input logic [STREAMS-1:0] busy_flags,
    input logic [STREAMS-1:0] close_flags
);

  // KNOWN CONTROL
  // Control outputs and the stream flags must be known out of reset, even from an unknown start.
  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {t1_ready, wb_valid, cw_ready, cwerr_valid, ev_wr_err, m_axi_awvalid, m_axi_wvalid,
       m_axi_bready, busy_flags, close_flags}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: unknown control output");
  end

  // CLOSE TOKENS
  // The specification bounds the hold of a close at 0 cycles, whatever the write side holds.
  a_close_take :
  assert property (@(posedge clk) rst_n && t1_valid && t1_close |-> t1_ready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: close token held on the level-1 input");
  end

  // A sample beat of a stream whose close still waits must not overtake the close.
  localparam int BW = $clog2(MAX_BEAMS);
  wire [BW+2:0] t1_stream = `IZS_STREAM(t1_beam[BW-1:0], t1_pass);

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    t1_valid && !t1_close && close_flags[t1_stream] |-> !t1_ready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: beat of beam %0d pass %0d taken while its close waits", t1_beam, t1_pass);
  end

  // WRITE ADDRESS CHANNEL
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: write address changed while stalled");
  end

  a_aw_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: AWVALID or WVALID high with rst_n low");
  end

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == 6'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awlen <= 8'd15)
  else begin
    izs_check_pkg::failures++;
    $error("%m: write ID, size, burst type or length out of range");
  end

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd32) <= 13'd4096)
  else begin
    izs_check_pkg::failures++;
    $error("%m: write burst crosses a 4 KiB boundary");
  end

  // MEMORY MAP
  // A block burst lies in the 28 MiB of buffers of its beam's slot, and a carry record is one
  // 8-beat burst of 256 bytes in the 896 KiB of records of its beam's megabyte.
  localparam logic [39:0] BUF_BYTES = 40'(MAX_BEAMS) << 25;
  localparam logic [39:0] CARRY_BYTES = 40'(MAX_BEAMS) << 20;
  wire [39:0] aw_rel = m_axi_awaddr - cfg_mem_base;
  wire [39:0] aw_carry_rel = aw_rel - BUF_BYTES;
  wire aw_in_buffers = aw_rel < BUF_BYTES && aw_rel[24:0] < 25'd28 << 20;
  wire aw_in_carry = aw_rel >= BUF_BYTES && aw_carry_rel < CARRY_BYTES &&
      aw_carry_rel[19:0] < 20'd896 << 10 && aw_carry_rel[7:0] == 8'd0 && m_axi_awlen == 8'd7;

  a_aw_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> aw_in_buffers || aw_in_carry)
  else begin
    izs_check_pkg::failures++;
    $error("%m: write burst at %h outside the buffers and carry records", m_axi_awaddr);
  end

  // PASS RANGE
  a_pass_range :
  assert property (@(posedge clk) disable iff (!rst_n) t1_valid |-> t1_pass < 3'(`IZS_PASSES))
  else begin
    izs_check_pkg::failures++;
    $error("%m: subband-trial beat of pass %0d", t1_pass);
  end

  // WRITE DATA CHANNEL
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: write data changed while stalled");
  end

  // W bursts pair with AW handshakes in order, and a burst may lead or trail its address. A burst
  // whose address is known has WLAST checked at every beat, and one that finished first is
  // checked against its length when the address arrives. A response needs both halves.
  int aw_lens[$];  // addresses waiting for their data burst
  int w_lens[$];  // data bursts that ended before their address
  int w_count;
  int bursts_done;
  int responses;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
      bursts_done = 0;
      responses = 0;
    end else begin
      // RESPONSES
      // Only bursts whose address and last beat were accepted in earlier cycles can be answered.
      if (m_axi_bvalid && m_axi_bready) begin
        responses++;
        assert (responses <= bursts_done)
        else begin
          izs_check_pkg::failures++;
          $error("write response %0d with %0d bursts complete", responses, bursts_done);
        end
      end

      // ADDRESS
      if (m_axi_awvalid && m_axi_awready) begin
        if (w_lens.size() > 0) begin
          assert (w_lens[0] == int'(m_axi_awlen) + 1)
          else begin
            izs_check_pkg::failures++;
            $error("WLAST at beat %0d of a %0d-beat burst", w_lens[0], int'(m_axi_awlen) + 1);
          end
          void'(w_lens.pop_front());
          bursts_done++;
        end else begin
          assert (aw_lens.size() > 0 || w_count < int'(m_axi_awlen) + 1)
          else begin
            izs_check_pkg::failures++;
            $error("%0d beats without WLAST before the address of a %0d-beat burst", w_count,
                   int'(m_axi_awlen) + 1);
          end
          aw_lens.push_back(int'(m_axi_awlen) + 1);
        end
      end

      // DATA
      if (m_axi_wvalid && m_axi_wready) begin
        w_count++;
        if (aw_lens.size() > 0) begin
          assert (m_axi_wlast == (w_count == aw_lens[0]) && w_count <= aw_lens[0])
          else begin
            izs_check_pkg::failures++;
            $error("WLAST %0d at beat %0d of a %0d-beat burst", m_axi_wlast, w_count, aw_lens[0]);
          end
        end
        if (m_axi_wlast) begin
          if (aw_lens.size() > 0) begin
            void'(aw_lens.pop_front());
            bursts_done++;
          end else begin
            w_lens.push_back(w_count);
          end
          w_count = 0;
        end
      end
    end
  end

  // BLOCK EVENTS
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_word
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: block event changed while stalled");
  end

  // CARRY BEATS
  int cw_count;
  always @(posedge clk) begin
    if (!rst_n) begin
      cw_count = 0;
    end else if (cw_valid && cw_ready) begin
      assert (int'(cw_beat) == cw_count && cw_last == (cw_count == 7))
      else begin
        izs_check_pkg::failures++;
        $error("carry beat %0d (last %0d) at position %0d", cw_beat, cw_last, cw_count);
      end
      cw_count = cw_last ? 0 : cw_count + 1;
    end
  end

  // PACKING SLOTS
  // Every packed word must leave in a burst before the same slot is written again.
  bit dirty[PACK_DEPTH];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PACK_DEPTH; i++) dirty[i] = 1'b0;
    end else begin
      if (pack_read) begin
        assert (dirty[pack_read_addr])
        else begin
          izs_check_pkg::failures++;
          $error("packing word %0d read without a write", pack_read_addr);
        end
        dirty[pack_read_addr] = 1'b0;
      end
      if (pack_write) begin
        assert (!dirty[pack_write_addr])
        else begin
          izs_check_pkg::failures++;
          $error("packing word %0d rewritten before its burst left", pack_write_addr);
        end
        dirty[pack_write_addr] = 1'b1;
      end
    end
  end

endmodule

bind izs_wdma izs_wdma_chk #(
    .MAX_BEAMS(MAX_BEAMS),
    .PACK_DEPTH(PACK_DEPTH),
    .PACK_AW(PACK_AW),
    .EVENT_W(EVENT_W),
    .STREAMS(STREAMS)
) u_wdma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_mem_base(cfg_mem_base),
    .t1_valid(t1_valid),
    .t1_close(t1_close),
    .t1_beam(t1_beam),
    .t1_pass(t1_pass),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .wb_valid(wb_valid),
    .wb_ready(wb_ready),
    .wb_word(wb_word),
    .cw_valid(cw_valid),
    .cw_ready(cw_ready),
    .cw_last(cw_last),
    .cw_beat(cw_beat),
    .pack_write(pack_write),
    .pack_read(pack_read),
    .pack_write_addr(in_pack_addr),
    .pack_read_addr(read_addr),
    .t1_ready(t1_ready),
    .cwerr_valid(cwerr_valid),
    .ev_wr_err(ev_wr_err),
    .busy_flags(busy_reg),
    .close_flags(close_wait_reg)
);
