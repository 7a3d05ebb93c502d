// Testbench classes of the top-level tests.
`include "izs_defs.vh"

package izs_tb_pkg;
  import izs_model_pkg::*;

  typedef bit [127:0] rec_q_t[$];

  `include "izs_tb_axi_mem.sv"

  // PROBE TRANSACTIONS
  class izs_tb_l2_beat;
    int tag;
    int tile;
    int round;
    int pos;
    bit first;
    bit last;
    bit rd_err;
    bit last_tile;
    bit [159:0] data;
  endclass

  class izs_tb_wb_event;
    bit done;
    int beam;
    int pass;
    longint blk;
    bit any_live;
    int live_count;
  endclass

  // filled by the bound probe
  izs_tb_l2_beat l2_beats[$];
  izs_tb_wb_event wb_events[$];
  int probe_bound = 0;
  int drop_events = 0;  // drop events of ingest, from its own probe
  int drop_arrivals = 0;  // spectra ingest dropped on arrival, from the same probe

  // GAUSSIAN NOISE
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // PULSE
  class izs_tb_pulse;
    int beam;
    longint t0;  // arrival at the top of the band, native samples
    real delay;  // band delay, native samples
    int width;  // native samples
    real amp;  // per channel
    bit found = 0;
    bit must_find = 0;

    function string show();
      return $sformatf("pulse beam %0d arrival %0d delay %0.1f width %0d amplitude %0.2f", beam, t0,
                       delay, width, amp);
    endfunction
  endclass

  // SIGNAL GENERATOR
  class izs_tb_gen;
    real ratio;
    int remap[Channels];
    real frac[Channels];
    real mean[64];
    real sigma[64];
    bit [31:0] mask[64][24];
    izs_tb_pulse pulses[$];
    int max_per_row;

    // Remap uniform in 1/f^2 with the top of the band on row 1023.
    function void make_band(bit wide);
      forever begin
        int count[Rows];
        real k_band;
        ratio = wide ? 2.0 + 0.7 * real'($urandom % 1000) / 1000.0 :
            1.2 + 0.4 * real'($urandom % 1000) / 1000.0;
        k_band = 1.0 - 1.0 / (ratio * ratio);
        foreach (count[r]) count[r] = 0;
        for (int ch = 0; ch < Channels; ch++) begin
          real f = 1.0 + (ratio - 1.0) * real'(ch) / real'(Channels - 1);
          real u = (1.0 - 1.0 / (f * f)) / k_band;
          frac[ch] = 1.0 - u;
          remap[ch] = int'($floor(1023.0 * u + 0.5));
          if (remap[ch] > 1023) remap[ch] = 1023;
          count[remap[ch]]++;
        end
        max_per_row = 0;
        foreach (count[r]) if (count[r] > max_per_row) max_per_row = count[r];
        if (max_per_row <= 4) break;
      end
    endfunction

    function void make_noise(int beams, real mean_lo, real mean_hi);
      for (int b = 0; b < 64; b++) begin
        mean[b] = mean_lo + (mean_hi - mean_lo) * real'($urandom % 1000) / 1000.0;
        sigma[b] = 3.0 + 12.0 * real'($urandom % 1000) / 1000.0;
      end
    endfunction

    function void make_masks(int beams, int dead_pct);
      for (int b = 0; b < 64; b++)
        for (int w = 0; w < 24; w++) begin
          mask[b][w] = 0;
          if (b < beams)
            for (int i = 0; i < 32; i++) mask[b][w][i] = $urandom_range(0, 99) < dead_pct;
        end
    endfunction

    // Pulse at S/N of about snr in its own width, before the tree's loss.
    function izs_tb_pulse add_pulse(int beam, longint t0, real delay, int width, real snr);
      izs_tb_pulse p = new();
      p.beam = beam;
      p.t0 = t0;
      p.delay = delay;
      p.width = width;
      p.amp = snr * sigma[beam] / $sqrt(real'(Channels) * real'(width));
      pulses.push_back(p);
      return p;
    endfunction

    function void spectrum(int beam, longint t, ref byte unsigned data[Channels]);
      for (int ch = 0; ch < Channels; ch++) begin
        real v = mean[beam] + sigma[beam] * gauss();
        foreach (pulses[n]) begin
          izs_tb_pulse p = pulses[n];
          real start, lo, hi;
          if (p.beam != beam) continue;
          start = real'(p.t0) + p.delay * frac[ch];
          lo = start > real'(t) ? start : real'(t);
          hi = start + p.width < real'(t + 1) ? start + p.width : real'(t + 1);
          if (hi > lo) v += p.amp * (hi - lo);
        end
        if (v < 0.0) v = 0.0;
        if (v > 255.0) v = 255.0;
        data[ch] = byte'(int'($floor(v + 0.5)));
      end
    endfunction
  endclass

  // BEAMFORMER SOURCE
  class izs_tb_source;
    virtual izs_spec_if vif;
    int gap_pct = 0;
    int sent = 0;

    function new(virtual izs_spec_if v);
      vif = v;
      vif.tvalid = 0;
      vif.tlast = 0;
    endfunction

    function void idle();
      vif.tvalid = 0;
      vif.tlast = 0;
    endfunction

    // Sends beats beats with TLAST on the last one; channels past 48 beats are random. Drives
    // change on the falling edge.
    task send(int beam, int beats, byte unsigned data[Channels], bit now = 0);
      for (int n = 0; n < beats; n++) begin
        bit [127:0] word;
        if (!now || n > 0) @(negedge vif.clk);
        while (gap_pct > 0 && $urandom_range(0, 99) < gap_pct) begin
          vif.tvalid = 0;
          @(negedge vif.clk);
        end
        for (int i = 0; i < 16; i++) word[8*i+:8] = n < SpecBeats ? data[16*n+i] : 8'($urandom);
        vif.tvalid = 1;
        vif.tdata = word;
        vif.tuser = 8'(beam);
        vif.tlast = n == beats - 1;
        @(posedge vif.clk);
        // TREADY is high outside reset, so a beat never waits
        if (vif.tready !== 1) break;
      end
      @(negedge vif.clk);
      idle();
      sent++;
    endtask
  endclass

  // APB DRIVER
  class izs_tb_apb;
    virtual izs_apb_if vif;
    int waits;
    int errors = 0;

    function new(virtual izs_apb_if v);
      vif = v;
      vif.psel = 0;
      vif.penable = 0;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
    endfunction

    task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr, input bit now = 0);
      if (!now) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      @(negedge vif.clk);
      vif.penable = 1;
      waits = -1;
      do begin
        @(posedge vif.clk);
        waits++;
      end while (vif.pready !== 1 && waits < 20000);
      if (addr < 16'h1000 && addr != 16'h0020 && waits > 1) begin
        errors++;
        $error("APB access to %h took %0d wait states", addr, waits);
      end
      if (vif.pready !== 1) begin
        errors++;
        $error("APB access to %h never completed", addr);
      end
      rdata = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      idle();
    endtask

    task write(bit [15:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      access(1, addr, data, unused, slverr);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, output bit slverr, input bit now = 0);
      access(0, addr, 0, data, slverr, now);
    endtask
  endclass

  // CANDIDATE SINK
  class izs_tb_sink;
    virtual izs_cand_if vif;
    virtual izs_rst_if rif;
    int ready_pct = 80;
    int stall_pct = 1;  // per mille of cycles that start a long stall
    int stall_cycles = 3000;
    bit hold = 0;  // output held off entirely
    bit [127:0] group[$];
    mailbox #(bit [127:0]) groups = new();
    int records = 0;
    int errors = 0;
    bit [128:0] prev;
    bit waiting = 0;

    function new(virtual izs_cand_if v, virtual izs_rst_if r);
      vif = v;
      rif = r;
      vif.tready = 0;
    endfunction

    task run();
      int stall = 0;
      forever begin
        @(posedge vif.clk);
        if (rif.rst_n !== 1) begin
          group.delete();
          waiting = 0;
          @(negedge vif.clk);
          vif.tready = 0;
          continue;
        end
        if (waiting && (vif.tvalid !== 1 || {vif.tdata, vif.tlast} !== prev)) begin
          errors++;
          $error("candidate stream: TVALID or payload changed before TREADY");
        end
        waiting = vif.tvalid === 1 && vif.tready !== 1;
        prev = {vif.tdata, vif.tlast};
        if (vif.tvalid === 1 && vif.tready === 1) begin
          group.push_back(vif.tdata);
          records++;
          if (vif.tlast === 1) begin
            foreach (group[i]) groups.put(group[i]);
            groups.put('1);  // end marker
            group.delete();
          end
        end
        if (stall > 0) stall--;
        else if ($urandom_range(0, 999) < stall_pct) stall = $urandom_range(stall_cycles / 4, stall_cycles);
        @(negedge vif.clk);
        vif.tready = !hold && stall == 0 && $urandom_range(0, 99) < ready_pct;
      end
    endtask
  endclass

  // SCOREBOARD
  class izs_tb_scoreboard extends izs_tb_mem_listener;
    izs_model model;
    int max_beams;
    int errors = 0;
    int l1_words = 0;
    int l1_skipped = 0;
    int l2_samples = 0;
    int l2_trial0 = 0;
    int l2_unknown = 0;
    int unsigned l2_max[Passes];
    int jobs_checked = 0;
    int cand_records = 0;
    // live rows of candidates against those of their own trial and sample
    int rows_checked = 0;
    int rows_edge = 0;  // in CFG_EDGE jobs
    int rows_mixed = 0;  // in jobs whose data samples have more than one set of live rows
    int rows_differ = 0;
    int rows_gap = -1;  // fewest samples between a CFG_EDGE data start and a checked sweep
    int rows_straddle = 0;  // sweeps that end on a sample straddling a configuration data start
    int rows_straddle_moved = 0;  // of them, with live bits that differ from the job's row content
    bit strict_l1 = 0;  // a buffer word written where the model holds no sample fails
    int l1_by_stream[int];  // level-1 words checked, by stream key
    int shed_summaries = 0;
    int shed_total = 0;
    int shed_count[int];  // blocks counted by SHED summaries, by beam and pass
    longint shed_first[int][$];
    bit own_summary[string];
    int job_summaries = 0;
    int storm_summaries = 0;
    bit allow_shed = 0;
    bit verbose = 0;
    izs_tb_pulse pulses[$];
    // injected read errors on tile data, as tile keys of the model
    int injected_tile_errors[$];
    int flagged_tile_errors = 0;
    // l2 job tracking
    izs_job l2_jobs[$];
    izs_job l2_job_of_tag[int];
    int l2_tag_tile[int];
    int unsigned l2_cache[32][Block];
    izs_job l2_cache_job;
    int l2_cache_tile = -1;

    function new(izs_model m, int beams_max);
      model = m;
      max_beams = beams_max;
    endfunction

    int l2_errors = 0;

    function void fail(string msg);
      errors++;
      if (errors - l2_errors <= 30) $error("%s", msg);
    endfunction

    // level-2 mismatches come by the thousand, so they have their own limit
    function void fail_l2(string msg);
      errors++;
      l2_errors++;
      if (l2_errors <= 12) $error("%s", msg);
    endfunction

    // A shed job's level-2 data is never used, so its mismatches are held until its own
    // summary shows that it was searched.
    int l2_held[string];
    string l2_held_msg[string][$];

    function void hold_l2(izs_job job, string msg);
      if (!l2_held.exists(job.name())) l2_held[job.name()] = 0;
      l2_held[job.name()]++;
      if (!l2_held_msg.exists(job.name()) || l2_held_msg[job.name()].size() < 12)
        l2_held_msg[job.name()].push_back(msg);
    endfunction

    function void release_l2(izs_job job);
      if (!l2_held.exists(job.name())) return;
      for (int n = 0; n < l2_held_msg[job.name()].size(); n++) fail_l2(l2_held_msg[job.name()][n]);
      errors += l2_held[job.name()] - l2_held_msg[job.name()].size();
      l2_errors += l2_held[job.name()] - l2_held_msg[job.name()].size();
      l2_held.delete(job.name());
      l2_held_msg.delete(job.name());
    endfunction

    function bit [39:0] carry_base();
      return model.mem_base + 40'(max_beams) * (40'd1 << 25);
    endfunction

    // LEVEL 1 IN MEMORY
    virtual function void mem_write(bit [39:0] addr, bit [255:0] data);
      int b, p, slot, j, s, q, t;
      if (addr >= model.mem_base && addr < carry_base()) begin
        // The block lookup is redone only where a word's address moves to another sample.
        izs_block blk;
        bit [39:0] looked;
        if (!model.buf_lookup(addr, b, p, slot, j, s, q)) begin
          fail($sformatf("buffer write at %h, in the part of the beam's slot that holds no buffer", addr));
          return;
        end
        for (int i = 0; i < 16; i++) begin
          bit [39:0] word = addr + 2 * i;
          int want;
          if (i == 0 || word >> 6 != looked >> 6) begin
            blk = model.l1_block(word);
            looked = word;
          end
          if (blk == null) begin
            l1_skipped++;
            if (strict_l1 && l1_skipped <= 10)
              fail($sformatf("level-1 word %s written where the model holds no sample",
                             model.l1_where(word, blk)));
            else if (strict_l1) errors++;
            continue;
          end
          l1_words++;
          if (!l1_by_stream.exists(stream_key(b, p))) l1_by_stream[stream_key(b, p)] = 0;
          l1_by_stream[stream_key(b, p)]++;
          want = model.l1_value(blk, word);
          if (data[16*i+:16] != 16'(want))
            fail($sformatf("level-1 word %s: memory %0d model %0d", model.l1_where(word, blk),
                           data[16*i+:16], want));
        end
      end else if (addr < carry_base() || addr >= carry_base() + 40'(max_beams) * (40'd1 << 20))
        fail($sformatf("write outside both regions at %h", addr));
      else if (!model.carry_lookup(addr, b, p, t))
        fail($sformatf("carry write at %h, in the part of the beam's carry space that holds no record", addr));
    endfunction

    virtual function void mem_read_error(bit [39:0] addr, int beats, int resp);
      int key = model.buf_tile_key(addr);
      if (key >= 0) injected_tile_errors.push_back(key);
    endfunction

    // LEVEL 2 ON THE TREE2 TO DETREND INTERFACE
    function void l2_release(izs_tb_wb_event ev);
      izs_job job;
      if (!ev.done) return;
      job = model.find_job(ev.beam, ev.pass, ev.blk);
      if (job == null) begin
        fail($sformatf("writer released beam %0d pass %0d block %0d, which the model has not closed",
                       ev.beam, ev.pass, ev.blk));
        // keep the level-2 sequence aligned: this job's beats are counted, not compared
        job = new();
        job.beam = ev.beam;
        job.pass = ev.pass;
        job.m = ev.blk;
        job.any_live = 1;
        job.shed = 1;
        l2_jobs.push_back(job);
        return;
      end
      if (ev.live_count != job.live_count || ev.any_live != job.any_live)
        fail($sformatf("%s released with live count %0d any %0d, model %0d %0d", job.name(),
                       ev.live_count, ev.any_live, job.live_count, job.any_live));
      if (verbose) $display("[%0t] released %s", $time, job.name());
      l2_jobs.push_back(job);
    endfunction

    // A tag carries one job from its first beat to the last beat of its last tile.
    function void l2_beat(izs_tb_l2_beat b);
      izs_job job;
      // a tag that starts over at an earlier tile belongs to a new job (the old one was shed)
      if (l2_job_of_tag.exists(b.tag) && b.first && b.round == 0 && b.tile <= l2_tag_tile[b.tag])
        l2_job_of_tag.delete(b.tag);
      l2_tag_tile[b.tag] = b.tile;
      if (!l2_job_of_tag.exists(b.tag)) begin
        // Jobs run in release order, but shed and skipped ones send no level-2 data, so the
        // first beat picks the oldest released job whose model values it matches.
        int pick = -1;
        foreach (l2_jobs[n])
          if (l2_jobs[n].any_live && (l2_jobs[n].cur == null || beat_matches(l2_jobs[n], b))) begin
            pick = n;
            break;
          end
        if (pick < 0) begin
          fail_l2($sformatf("level-2 data for tag %0d matches no released job", b.tag));
          if (l2_jobs.size() == 0) return;
          pick = 0;
        end
        if (verbose && pick > 0) $display("level-2 tag %0d: %0d released jobs passed over", b.tag, pick);
        if (verbose)
          $display("level-2 tag %0d tile %0d pos %0d: %s (vstart %0d vend %0d)", b.tag, b.tile, b.pos,
                   l2_jobs[pick].name(), l2_jobs[pick].vstart, l2_jobs[pick].vend);
        l2_job_of_tag[b.tag] = l2_jobs[pick];
        // pop rather than slice, since one simulator keeps an element in an empty q[q.size():$]
        repeat (pick + 1) void'(l2_jobs.pop_front());
      end
      job = l2_job_of_tag[b.tag];
      if (b.last_tile && b.round == 3 && b.last) l2_job_of_tag.delete(b.tag);
      if (job.cur == null) begin
        l2_unknown++;
        return;
      end
      if (b.tile < job.first_tile()) fail($sformatf("%s sends tile %0d", job.name(), b.tile));
      if (b.rd_err) begin
        if (b.first && b.round == 0) begin
          int hit = -1;
          foreach (injected_tile_errors[i])
            if (injected_tile_errors[i] == tile_key(job.beam, job.pass, int'(job.m % 4), b.tile) ||
                injected_tile_errors[i] == tile_key(job.beam, job.pass, int'((job.m + 3) % 4), b.tile))
              hit = i;
          if (hit < 0) fail($sformatf("%s tile %0d flagged with a read error never injected", job.name(), b.tile));
          else injected_tile_errors.delete(hit);
          job.err_tile[b.tile] = 1;
          flagged_tile_errors++;
        end
        return;
      end
      if (l2_cache_job != job || l2_cache_tile != b.tile) begin
        job.level2(b.tile, l2_cache);
        l2_cache_job = job;
        l2_cache_tile = b.tile;
      end
      // trial 0 of tree2 is the plain sum of the subbands' trial-0 words
      if (b.tile == 0 && b.round == 0 && job.data_at(0, Block + b.pos)) begin
        int unsigned sum = 0;
        for (int q = 0; q < Subbands; q++) sum += job.l1_at(0, q, Block + b.pos);
        l2_trial0++;
        if (b.data[19:0] != 20'(sum))
          hold_l2(job, $sformatf("level-2 trial 0 of %s sample %0d: %0d, subband sum %0d", job.name(), b.pos,
                         b.data[19:0], sum));
      end
      for (int i = 0; i < 8; i++) begin
        int r = 8 * b.round + i;
        int t = 32 * b.tile + r;
        if (!job.data_at(t, Block + b.pos)) continue;
        l2_samples++;
        if (l2_cache[r][b.pos] > l2_max[job.pass]) l2_max[job.pass] = l2_cache[r][b.pos];
        if (b.data[20*i+:20] != 20'(l2_cache[r][b.pos]))
          hold_l2(job, $sformatf("level-2 %s trial %0d sample %0d: design %0d model %0d", job.name(), t,
                         b.pos, b.data[20*i+:20], l2_cache[r][b.pos]));
      end
    endfunction

    function bit beat_matches(izs_job job, izs_tb_l2_beat b);
      int tau = Block + b.pos;
      if (b.rd_err || b.tile < job.first_tile()) return 0;
      for (int i = 0; i < 8; i++) begin
        int t = 32 * b.tile + 8 * b.round + i;
        int unsigned sum = 0;
        if (!job.data_at(t, tau)) continue;
        for (int q = 0; q < Subbands; q++) sum += job.l1_at(b.tile, q, tau - d2[t][q]);
        if (b.data[20*i+:20] != 20'(sum)) return 0;
      end
      return 1;
    endfunction

    // RECORDS
    function void record_group(bit [127:0] recs[$]);
      bit [127:0] sum = recs[recs.size()-1];
      int beam = rec_beam(sum);
      int pass = rec_pass(sum);
      longint m = rec_block(sum);
      izs_job job;
      if (!sum[0]) begin
        fail("record group does not end in a summary");
        return;
      end
      for (int i = 0; i + 1 < recs.size(); i++)
        if (recs[i][0]) fail($sformatf("summary inside a group: %h", recs[i]));
      if (verbose) begin
        izs_record r = new();
        r.data = sum;
        $display("group of %0d records: %s", recs.size(), r.show());
      end
      if (sum[FlagShed]) begin
        izs_job first = model.find_job(beam, pass, m);
        int count = sum[31:16];
        shed_summaries++;
        if (!allow_shed) fail($sformatf("unexpected SHED summary beam %0d pass %0d block %0d", beam, pass, m));
        if (sum[7:0] != 8'h05 || sum[122:112] != 0 || sum[127:126] != 0 || sum[15:14] != 0)
          fail($sformatf("SHED summary flags %02h live %0d, zero fields %b %b", sum[7:0], sum[122:112],
                         sum[127:126], sum[15:14]));
        if (count == 0) fail($sformatf("SHED summary beam %0d pass %0d with count 0", beam, pass));
        if (first == null)
          fail($sformatf("SHED summary names beam %0d pass %0d block %0d, unknown", beam, pass, m));
        else if (sum[79:32] != 48'(model.sample_of(first)))
          fail($sformatf("SHED summary sample %0d, block %0d starts at %0d", $signed(sum[79:32]), m,
                         model.sample_of(first)));
        // Which blocks a summary counts is left to timing, so only its first block and the
        // count are kept for the final accounting.
        if (!shed_count.exists(beam * Passes + pass)) shed_count[beam*Passes+pass] = 0;
        shed_count[beam*Passes+pass] += count;
        shed_first[beam*Passes+pass].push_back(m);
        shed_total += count;
        if (recs.size() != 1) fail("SHED summary with candidates");
        return;
      end
      job = model.find_job(beam, pass, m);
      if (job == null) begin
        izs_record r = new();
        r.data = sum;
        fail($sformatf("%0d records for beam %0d pass %0d block %0d, which the model has not released: %s",
                       recs.size(), beam, pass, m, r.show()));
        return;
      end
      if (job.evaluated || job.shed) begin
        fail($sformatf("%s reported twice or after a later block", job.name()));
        return;
      end
      own_summary[job.name()] = 1;
      release_l2(job);
      model.evaluate(job);
      jobs_checked++;
      job_summaries++;
      if (sum[FlagStorm]) storm_summaries++;
      if (recs.size() != job.records.size())
        fail($sformatf("%s: %0d records, model %0d", job.name(), recs.size(), job.records.size()));
      for (int i = 0; i < recs.size() || i < job.records.size(); i++) begin
        string got = i < recs.size() ? $sformatf("%h", recs[i]) : "none";
        string want = i < job.records.size() ? job.records[i].show() : "none";
        if (i >= recs.size() || i >= job.records.size() || recs[i] != job.records[i].data) begin
          izs_record r = new();
          if (i < recs.size()) r.data = recs[i];
          fail($sformatf("%s record %0d: design %s | model %s", job.name(), i,
                         i < recs.size() ? r.show() : got, want));
        end
      end
      for (int i = 0; i + 1 < recs.size(); i++) check_sweep(job, recs[i]);
      for (int i = 0; i + 1 < recs.size(); i++) check_rows(job, recs[i]);
      cand_records += recs.size() - 1;
      note_pulses(job, recs);
      // free the older block once both jobs that read it are done
      job.prev = null;
    endfunction

    // Every sample of the boxcar lies in the job's valid range with its whole sweep.
    function void check_sweep(izs_job job, bit [127:0] rec);
      int trial = rec[25:16];
      int w = 1 << rec[29:26];
      longint k = ((longint'(rec[79:32]) - job.phi) >>> job.pass) + w - 1;
      longint tau = k + job.c - longint'(Block) * (job.m - 1);
      // Samples of a boxcar before the block come through the carry of the job before, so
      // only those of the job's own block are held to its valid range.
      longint first = tau - w + 1 < Block ? longint'(Block) : tau - w + 1;
      if (tau < Block || tau > job.vend || first - trial < job.vstart)
        fail($sformatf("%s candidate trial %0d width %0d at tile position %0d, valid range %0d to %0d",
                       job.name(), trial, w, tau, job.vstart, job.vend));
    endfunction

    // The live field of a candidate against the live rows of its trial at its sample, taken
    // through the tree from the configuration of each row's sample.
    function void check_rows(izs_job job, bit [127:0] rec);
      int trial = rec[25:16];
      int w = 1 << rec[29:26];
      longint k = ((longint'(rec[79:32]) - job.phi) >>> job.pass) + w - 1;
      longint tau = k + job.c - longint'(Block) * (job.m - 1);
      // A sweep that ends on a sample straddling a configuration data start reads that sample's
      // live bits, which are those of the new row content. The sample holds zero in every row and
      // does not change the job's count, so its rows are counted with the content before it.
      int want = tau < 0 || tau > 2047 ? -1 : job.rows_live(trial, int'(tau), 1);
      rows_checked++;
      if (tau >= 0 && tau <= 2047 && job.straddle_at(int'(tau))) begin
        rows_straddle++;
        if (job.rows_live(trial, int'(tau)) != want) rows_straddle_moved++;
      end
      if (job.mixed_rows()) rows_mixed++;
      if (job.cfg_edge) begin
        int gap = int'(tau) - trial - job.vstart;
        rows_edge++;
        if (rows_gap < 0 || gap < rows_gap) rows_gap = gap;
      end
      if (want != int'(rec[122:112])) begin
        rows_differ++;
        fail($sformatf("%s candidate trial %0d at tile position %0d has live rows %0d, its trial has %0d",
                       job.name(), trial, tau, rec[122:112], want));
      end
    endfunction

    function void note_pulses(izs_job job, bit [127:0] recs[$]);
      foreach (pulses[n]) begin
        izs_tb_pulse p = pulses[n];
        longint arrive = p.t0 + longint'(p.delay);
        int trial = int'(p.delay / real'(1 << job.pass) + 0.5);
        if (p.beam != job.beam) continue;
        foreach (recs[i]) begin
          longint s = recs[i][79:32];
          int t = recs[i][25:16];
          if (recs[i][0]) continue;
          if (t >= trial - 8 && t <= trial + 8 && s >= arrive - 2 * p.width - 16 &&
              s <= arrive + 2 * p.width + 16)
            p.found = 1;
        end
      end
    endfunction

    // Every released block without a summary of its own is counted by exactly one SHED
    // summary of its beam and pass.
    function void final_check();
      int missing[int];
      longint unsummarized[int][$];
      foreach (model.released[i]) begin
        izs_job j = model.released[i];
        int key = j.beam * Passes + j.pass;
        if (own_summary.exists(j.name())) continue;
        if (!missing.exists(key)) missing[key] = 0;
        missing[key]++;
        unsummarized[key].push_back(j.m);
      end
      foreach (missing[key])
        if (!shed_count.exists(key) || shed_count[key] != missing[key])
          fail($sformatf("beam %0d pass %0d: %0d blocks without a summary, SHED summaries count %0d",
                         key / Passes, key % Passes, missing[key],
                         shed_count.exists(key) ? shed_count[key] : 0));
      foreach (shed_count[key]) begin
        if (!missing.exists(key))
          fail($sformatf("beam %0d pass %0d: SHED summaries count %0d, every block has its summary",
                         key / Passes, key % Passes, shed_count[key]));
        for (int n = 0; n < shed_first[key].size(); n++) begin
          longint m = shed_first[key][n];
          int hits[$];
          int again[$];
          if (missing.exists(key)) hits = unsummarized[key].find_index(x) with (x == m);
          again = shed_first[key].find_index(x) with (x == m);
          if (hits.size() == 0)
            fail($sformatf("SHED summary of beam %0d pass %0d names block %0d, which has its own summary",
                           key / Passes, key % Passes, m));
          if (again.size() > 1 && again[0] == n)
            fail($sformatf("beam %0d pass %0d: %0d SHED summaries name block %0d first",
                           key / Passes, key % Passes, again.size(), m));
        end
      end
      foreach (l2_held[name])
        $display("%s: %0d level-2 mismatches after it was shed, not counted", name, l2_held[name]);
      if (injected_tile_errors.size() != 0)
        fail($sformatf("%0d injected tile read errors never flagged on level 2", injected_tile_errors.size()));
    endfunction
  endclass

  // ENVIRONMENT AND TESTS
  class izs_tb_env;
    virtual izs_rst_if rif;
    virtual izs_spec_if sif;
    virtual izs_apb_if pif;
    virtual izs_cand_if cif;
    virtual izs_axi_if aif;
    int max_beams;
    string test;
    int seed;

    izs_model model;
    izs_tb_gen gen;
    izs_tb_source source;
    izs_tb_apb apb;
    izs_tb_sink sink;
    izs_tb_axi_mem mem;
    izs_tb_scoreboard sb;

    // scenario
    int beams = 1;
    bit [5:0] pass_en = 6'b000001;
    int frames = 1100;
    int frame_cycles = 0;
    bit wide = 0;
    real mean_lo = 20.0;
    real mean_hi = 120.0;
    int dead_pct = 3;
    int masked_beam = -1;
    int snr_thr = 16'h0800;
    bit zdm = 0;
    int pulses = 4;
    real pulse_snr = 12.0;
    bit reset_mid = 0;
    bit slverr = 0;
    bit model_only = 0;
    int fault_pct = 0;
    bit reconfig = 0;
    int stall_until = 0;
    bit allow_shed = 0;
    int burst_frames = 1;
    bit [5:1] dec_sum = 0;
    bit strict_l1 = 0;
    int lost_frame = -1;
    int lost_beam = -1;
    longint limit = 20_000_000;
    longint cycle = 0;
    longint drain_limit = 3_000_000;
    bit verbose = 0;
    int errors = 0;

    function new(virtual izs_rst_if r, virtual izs_spec_if s, virtual izs_apb_if p,
                 virtual izs_cand_if c, virtual izs_axi_if a, int beams_max);
      rif = r;
      sif = s;
      pif = p;
      cif = c;
      aif = a;
      max_beams = beams_max;
      source = new(s);
      apb = new(p);
      sink = new(c, r);
      mem = new(a, r);
      gen = new();
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    function void configure();
      int plus;
      if (!$value$plusargs("TEST=%s", test)) test = "pass0";
      if ($value$plusargs("BEAMS=%d", plus)) beams = plus;
      if (beams < 1) beams = 1;
      if (beams > max_beams) beams = max_beams;
      case (test)
        "pass0": beams = 1;
        "beams": ;
        "wideband": begin
          wide = 1;
          mean_lo = 120.0;
          mean_hi = 136.0;
        end
        "masked": begin
          if (beams < 2) beams = 2;
          masked_beam = 1;
        end
        "reset": reset_mid = 1;
        "slverr": begin
          slverr = 1;
          frames = 2300;
        end
        "decimated": begin
          pass_en = 6'b001111;
          frames = 2200;
        end
        "zdm": zdm = 1;
        "framing": begin
          if (beams < 2) beams = 2;
          fault_pct = 3;
        end
        "stall": begin
          // soft shed needs an overdue job and a queued one at a later boundary
          frames = 4300;
          stall_until = 4200;
          allow_shed = 1;
        end
        "linerate": begin
          if (beams < 2) beams = 2;
          burst_frames = max_beams / beams;
        end
        "storm": begin
          pulse_snr = 80.0;
          pulses = 6;
        end
        "reconfig": begin
          reconfig = 1;
          frames = 1250;
          if (beams >= max_beams) beams = max_beams - 1;
        end
        "lost_end": begin
          if (beams < 2) beams = 2;
          pulses = 0;
          lost_beam = 1;
          lost_frame = Block - 1;
        end
        "sum_fullscale": begin
          beams = 1;
          pass_en = 6'b001111;
          dec_sum = 5'b00111;
          wide = 1;
          mean_lo = 200.0;
          mean_hi = 240.0;
          pulses = 0;
          frames = 4700;
          frame_cycles = 500;
        end
        "pending_write": begin
          if (beams < 2) beams = 2;
          frames = 1250;
        end
        "cfg_change": begin
          if (beams < 2) beams = 2;
          pulses = 0;
          frames = 1400;
        end
        "edge256": begin
          beams = 1;
          pass_en = 6'b001000;
          pulses = 0;
          frames = 9400;
          frame_cycles = 300;
        end
        "counters": begin
          beams = 1;
          pulses = 0;
          frames = 0;
        end
        "desc_loss", "stop_frame", "stop_shed", "stop_held", "kill_half": configure_control();
        "stop_open", "drop_stray": configure_control();
        "bresp_hold", "carry_err_late": configure_control();
        "drop_stop", "drop_beams", "reopen", "commit_frame0": configure_control();
        "carry_hold": configure_control();
        "drain_backlog": configure_drain();
        "frame_edges", "frame_edges_six": edge_configure();
        "rows_mask", "rows_remap", "rows_dead": rows_configure();
        "pass5_job", "pass5_edge", "pass45_change", "pass5_shed", "pass5_add", "stop_six": pass_configure();
        "stop_pending", "straddle_sweep": pass_configure();
        default: if (!cover_configure()) fail($sformatf("unknown test %s", test));
      endcase
      mem.latency = 300 + $urandom_range(0, 200);
      mem.jitter = $urandom_range(0, 150);
      if ($test$plusargs("MODEL_ONLY")) model_only = 1;
      if ($test$plusargs("VERBOSE")) verbose = 1;
      if ($value$plusargs("FRAMES=%d", plus)) frames = plus;
      if ($value$plusargs("FRAME_CYCLES=%d", plus)) frame_cycles = plus;
      if ($value$plusargs("LATENCY=%d", plus)) mem.latency = plus;
      if ($value$plusargs("LIMIT=%d", plus)) limit = plus;
      if ($value$plusargs("PASS_EN=%b", plus)) pass_en = plus;
      if (frame_cycles == 0)
        frame_cycles = 400 + 260 * (beams + reconfig) * (pass_en == 6'b000001 && !reconfig ? 1 : 2);
    endfunction

    function void new_model();
      model = new(max_beams);
      if (sb == null) sb = new(model, max_beams);
      else begin
        izs_tb_scoreboard old = sb;
        sb = new(model, max_beams);
        sb.errors = old.errors;
      end
      mem.listener = sb;
      sb.allow_shed = allow_shed;
      sb.strict_l1 = strict_l1;
      sb.verbose = verbose;
      l2_beats.delete();
      wb_events.delete();
    endfunction

    // WATCHDOG
    task watchdog();
      forever begin
        @(posedge sif.clk);
        cycle++;
        if (cycle >= limit) $fatal(1, "watchdog: %0d cycles without the end of test %s", cycle, test);
      end
    endtask

    // PROBES AND RECORDS
    task consume();
      bit [127:0] recs[$];
      forever begin
        @(posedge sif.clk);
        while (wb_events.size() > 0) sb.l2_release(wb_events.pop_front());
        while (l2_beats.size() > 0) sb.l2_beat(l2_beats.pop_front());
        while (sink.groups.num() > 0) begin
          bit [127:0] r;
          void'(sink.groups.try_get(r));
          if (r === '1) begin
            sb.record_group(recs);
            recs.delete();
          end else recs.push_back(r);
        end
      end
    endtask

    // REGISTERS
    task reg_write(bit [15:0] addr, bit [31:0] data);
      bit err;
      bit want = model.apb_write(addr, data);
      if (model_only) return;
      apb.write(addr, data, err);
      if (err !== want) fail($sformatf("APB write %h = %h: PSLVERR %0d, expected %0d", addr, data, err, want));
    endtask

    task reg_read(bit [15:0] addr, output bit [31:0] data);
      bit err;
      apb.read(addr, data, err);
      if (err) fail($sformatf("APB read %h: PSLVERR", addr));
    endtask

    task bring_up();
      bit [39:0] base = {4'h0, 4'($urandom), 32'($urandom)} & 40'h0F_FFFF_F000;
      foreach (gen.remap[ch]) reg_write(RegRemap + 16'(4 * ch), gen.remap[ch]);
      for (int b = 0; b < beams; b++)
        for (int w = 0; w < 24; w++) reg_write(RegMask + 16'(4 * (24 * b + w)), gen.mask[b][w]);
      reg_write(RegCtrl, {10'h0, dec_sum, 1'b0, 8'h80, 7'h0, zdm});
      reg_write(RegBeams, beams);
      reg_write(RegPassEn, pass_en);
      reg_write(RegSnrThr, snr_thr);
      rif.mem_base = base;
      reg_write(RegMemBaseLo, base[31:0]);
      reg_write(RegMemBaseHi, base[39:32]);
      reg_write(RegIrqEnable, 32'h7F);
      reg_write(RegCmd, CmdCommit);
      reg_write(RegCmd, CmdRun);
    endtask

    // STIMULUS
    task make_signal();
      gen.pulses.delete();
      gen.make_band(wide);
      gen.make_noise(beams, mean_lo, mean_hi);
      gen.make_masks(beams, dead_pct);
      if (masked_beam >= 0) for (int w = 0; w < 24; w++) gen.mask[masked_beam][w] = '1;
      for (int n = 0; n < pulses; n++) begin
        int b = $urandom_range(0, beams - 1);
        // Passes 4 and 5 widen the draw only where they are enabled, so that the other tests
        // keep their stimulus.
        int p = pass_en == 6'b000001 ? 0 : $urandom_range(0, pass_en[5:4] != 0 ? 5 : 3);
        int wmax = p == 0 ? 64 : 256;
        int width = 1 << $urandom_range(0, $clog2(wmax));
        real delay = p == 0 ? real'($urandom_range(0, 900)) : real'($urandom_range(600, 1000) << p) / 1.0;
        longint t0;
        if (delay > frames - 300) delay = frames / 3;
        t0 = $urandom_range(100, frames - int'(delay) - width - 50 > 100 ? frames - int'(delay) - width - 50 : 101);
        sb.pulses.push_back(gen.add_pulse(b, t0, delay, width, pulse_snr + $urandom_range(0, 6)));
      end
      case (test)
        // strong pulse early in block 0 of the beam whose last spectrum is lost
        "lost_end": must_find(1, 300, 150.0, 4, 30.0);
        // one sweep across the mask change, one after it, one across the boundary of a beam
        // left unchanged
        "cfg_change": begin
          sb.pulses.push_back(gen.add_pulse(0, 960, 120.0, 2, 30.0));
          must_find(0, 1150, 100.0, 4, 30.0);
          must_find(1, 980, 100.0, 2, 30.0);
        end
        // width 256 in pass 3 centred on the edge of blocks 0 and 1 (native 8,192)
        "edge256": must_find(0, 2368, 4800.0, 2048, 40.0);
        default: ;
      endcase
      cover_signal();
      rows_signal();
      pass_signal();
    endtask

    function void must_find(int beam, longint t0, real delay, int width, real snr);
      izs_tb_pulse p = gen.add_pulse(beam, t0, delay, width, snr);
      p.must_find = 1;
      sb.pulses.push_back(p);
    endfunction

    // One spectrum, with a framing fault now and then when faults are enabled.
    task spectrum(int b, longint t);
      byte unsigned data[Channels];
      int beats = SpecBeats;
      int beam = b;
      gen.spectrum(b, t, data);
      if (fault_pct > 0 && $urandom_range(0, 99) < fault_pct) begin
        case ($urandom_range(0, 3))
          0: beats = $urandom_range(1, SpecBeats - 1);
          1: beats = $urandom_range(SpecBeats + 1, SpecBeats + 12);
          2: if (b > 0) return;  // missing beam
          3: begin
            // bad beam ahead of the good one
            int bad = $urandom_range(model.active.beams, 255);
            if (!model_only) source.send(bad, SpecBeats, data);
            model.spectrum(bad, SpecBeats, data);
          end
        endcase
      end
      for (int ch = 16 * beats; ch < Channels; ch++) data[ch] = 0;
      if (!model_only) source.send(beam, beats, data);
      model.spectrum(beam, beats, data);
    endtask

    task traffic(int count);
      longint start = cycle;
      for (int f = 0; f < count; f++) begin
        longint t = model.frame + 1;
        // whole frames at line rate in bursts that fit the input FIFO
        if (f % burst_frames == 0)
          while (!model_only && cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        // the beam count can change on the boundary frame's first spectrum
        for (int b = 0; b < (b == 0 ? beams : model.active.beams); b++)
          if (t != lost_frame || b != lost_beam) spectrum(b, t);
        if (f == 500 && !model_only && (test == "pending_write" || test == "cfg_change"))
          fork
            if (test == "pending_write") pending_writes();
            else mask_change();
          join_none
        if (reconfig && f == 500) begin
          if (model_only) change_config();
          else
            fork
              change_config();
            join_none
        end
      end
    endtask

    // New remap, one beam's mask, one more beam and a new threshold, armed mid-block.
    task change_config();
      izs_tb_gen next = new();
      next.make_band(!wide);
      foreach (next.remap[ch]) begin
        gen.remap[ch] = next.remap[ch];
        gen.frac[ch] = next.frac[ch];
        reg_write(RegRemap + 16'(4 * ch), next.remap[ch]);
      end
      for (int w = 0; w < 24; w++) reg_write(RegMask + 16'(w * 4), $urandom & $urandom & $urandom);
      reg_write(RegBeams, beams + 1);
      reg_write(RegPassEn, pass_en | 6'b000010);
      reg_write(RegSnrThr, snr_thr + 16'h0080);
      reg_write(RegCmd, CmdCommit);
      beams = beams + 1;
    endtask

    // Beam 0's mask changes at the next boundary.
    task mask_change();
      for (int w = 0; w < 24; w++) begin
        gen.mask[0][w] = gen.mask[0][w] | ($urandom & $urandom & $urandom);
        reg_write(RegMask + 16'(4 * w), gen.mask[0][w]);
      end
      reg_write(RegCmd, CmdCommit);
    endtask

    // SHADOW WRITES WHILE A COMMIT IS PENDING
    task check_shadow(string when);
      bit [31:0] value;
      izs_cfg sh = model.shadow;
      reg_read(RegCtrl, value);
      if (value != sh.ctrl_word()) fail($sformatf("CTRL %h %s, committed %h", value, when, sh.ctrl_word()));
      reg_read(RegBeams, value);
      if (value != sh.beams) fail($sformatf("BEAMS %0d %s, committed %0d", value, when, sh.beams));
      reg_read(RegPassEn, value);
      if (value != sh.pass_en) fail($sformatf("PASS_EN %b %s, committed %b", value, when, sh.pass_en));
      reg_read(RegSnrThr, value);
      if (value != sh.snr_thr) fail($sformatf("SNR_THR %h %s, committed %h", value, when, sh.snr_thr));
      for (int ch = 0; ch < Channels; ch += 7) begin
        reg_read(RegRemap + 16'(4 * ch), value);
        if (value != sh.remap[ch]) fail($sformatf("REMAP[%0d] %0d %s, committed %0d", ch, value, when, sh.remap[ch]));
      end
      for (int w = 0; w < 24 * beams; w++) begin
        reg_read(RegMask + 16'(4 * w), value);
        if (value != sh.mask[w/24][w%24])
          fail($sformatf("MASK[%0d][%0d] %h %s, committed %h", w / 24, w % 24, value, when, sh.mask[w/24][w%24]));
      end
    endtask

    task pending_writes();
      bit [31:0] value;
      bit err;
      int accepted = 0;
      int refused = 0;
      bit [15:0] scalars[3] = '{RegSnrThr, RegPassEn, RegBeams};
      reg_write(RegSnrThr, snr_thr + 16'h0100);
      for (int w = 0; w < 24; w++) reg_write(RegMask + 16'(4 * (24 + w)), $urandom & $urandom & $urandom);
      reg_write(RegCmd, CmdCommit);
      apb.write(RegIrqStatus, 32'h1 << `IZS_IRQ_COMMIT_DONE, err);

      // each of these is refused while the COMMIT waits for its boundary
      reg_write(RegRemap + 16'(4 * $urandom_range(0, Channels - 1)), $urandom);
      reg_write(RegMask + 16'(4 * $urandom_range(0, 24 * max_beams - 1)), $urandom);
      reg_write(RegCtrl, 32'h003E_8001);
      reg_write(RegBeams, 1);
      reg_write(RegPassEn, 6'b000011);
      reg_write(RegSnrThr, 16'h0100);
      reg_write(RegCmd, CmdCommit);
      reg_read(RegStatus, value);
      if (!value[1]) fail($sformatf("STATUS %h: COMMIT_PENDING clear before the boundary", value));
      check_shadow("while pending");

      // Writes of the committed values run back to back across the activation. The design
      // activates a little after the model, so a write that is accepted is checked against
      // COMMIT_DONE instead of the model.
      wait (model.frame >= Block - 6);
      while (accepted < 4 && cycle < limit) begin
        bit [15:0] addr = scalars[(accepted + refused) % 3];
        bit [31:0] data = addr == RegSnrThr ? model.shadow.snr_thr :
            (addr == RegPassEn ? model.shadow.pass_en : model.shadow.beams);
        apb.write(addr, data, err);
        if (err) refused++;
        else begin
          accepted++;
          reg_read(RegIrqStatus, value);
          if (!value[`IZS_IRQ_COMMIT_DONE])
            fail($sformatf("write to %h accepted before the activation", addr));
        end
      end
      if (refused == 0) fail("no shadow write was refused near the boundary");
      $display("[%0d] shadow writes near the boundary: %0d refused, then %0d accepted", cycle, refused, accepted);
      check_shadow("after the activation");
    endtask

    // COUNTER AND IRQ MEETINGS
    // Offsets of an access against a short spectrum's event: each access is moved one cycle
    // per trial, and the result must change once, from one side of the event to the other.
    task counters_test();
      localparam int Sweep = 90;
      int result[4][$];
      int offset[4][$];
      int edge_at[4];
      bit [31:0] value;
      bit err;
      bit [15:0] cnt_short = RegCntBase(1);
      for (int mode = 0; mode < 4; mode++)
        for (int off = 0; off < Sweep; off++) begin
          byte unsigned data[Channels];
          longint beat_cycle, done_cycle;
          apb.write(cnt_short, 0, err);
          apb.write(RegIrqStatus, 32'h1 << `IZS_IRQ_FRAMING, err);
          repeat (40) @(posedge sif.clk);
          gen.spectrum(0, model.frame + 1, data);
          for (int ch = 16; ch < Channels; ch++) data[ch] = 0;
          fork
            begin
              source.send(0, 1, data);
              beat_cycle = cycle;
            end
            begin
              repeat (off) @(posedge sif.clk);
              case (mode)
                0: apb.write(cnt_short, $urandom, err);
                1: apb.read(cnt_short, value, err);
                2: apb.write(RegIrqStatus, 32'h1 << `IZS_IRQ_FRAMING, err);
                default: apb.read(RegIrqStatus, value, err);
              endcase
              done_cycle = cycle;
            end
          join
          model.spectrum(0, 1, data);
          if (err) fail($sformatf("PSLVERR in meeting mode %0d", mode));
          repeat (200) @(posedge sif.clk);
          if (mode == 0) reg_read(cnt_short, value);
          if (mode == 2) reg_read(RegIrqStatus, value);
          if (mode >= 2) value = value[`IZS_IRQ_FRAMING];
          if (value > 1) fail($sformatf("meeting mode %0d offset %0d: counter %0d", mode, off, value));
          result[mode].push_back(value);
          offset[mode].push_back(int'(done_cycle - beat_cycle));
        end
      // clears read 1 before the event and 0 after, reads 0 before and 1 after
      for (int mode = 0; mode < 4; mode++) begin
        int early = mode % 2 == 0 ? 1 : 0;
        int changes = 0;
        edge_at[mode] = 0;
        for (int n = 1; n < Sweep; n++)
          if (result[mode][n] != result[mode][n-1]) begin
            changes++;
            edge_at[mode] = offset[mode][n];
          end
        if (changes != 1 || result[mode][0] != early)
          fail($sformatf("meeting mode %0d: %0d changes over the sweep, first result %0d", mode, changes,
                         result[mode][0]));
      end
      $display("meetings: counter clear from offset %0d, counter seen from %0d, W1C from %0d, bit seen from %0d",
               edge_at[0], edge_at[1], edge_at[2], edge_at[3]);
      // The counter and the IRQ bit are set by the same event, so a clear and a W1C must meet
      // it alike, and neither may lose an event that a read two cycles earlier already saw.
      if (edge_at[0] - edge_at[1] != edge_at[2] - edge_at[3])
        fail("counter clear and IRQ W1C meet the event differently");
      if (edge_at[0] < edge_at[1] - 1 || edge_at[2] < edge_at[3] - 1)
        fail("a clear after the event was visible left the count");

      // FRAME_LO captures FRAME_HI, and neither is writable
      for (int n = 0; n < 8; n++) begin
        longint begun = model.frames_begun;
        reg_read(16'h0030, value);
        if (value != begun && value != model.frames_begun)
          fail($sformatf("FRAME_LO %0d, frames begun %0d", value, begun));
        reg_read(16'h0034, value);
        if (value != 48'(model.frames_begun) >> 32) fail($sformatf("FRAME_HI %h", value));
      end
      reg_write(16'h0030, 1);
      reg_write(16'h0034, 1);

      // leave the counters as the model holds them
      apb.write(cnt_short, 0, err);
      apb.write(RegIrqStatus, 32'h1 << `IZS_IRQ_FRAMING, err);
      model.cnt_short = 0;
    endtask

    task reset_dut(int len);
      @(negedge sif.clk);
      rif.rst_n = 0;
      source.idle();
      apb.idle();
      repeat (len) @(negedge sif.clk);
      rif.rst_n = 1;
    endtask

    // Reset in mid-traffic, then a register read and a spectrum beat in the first cycle after it.
    task reset_in_traffic();
      bit [31:0] id;
      bit err;
      byte unsigned data[Channels];
      fork
        begin
          fork
            traffic(frames);
          join_none
          repeat ($urandom_range(20000, 60000)) @(posedge sif.clk);
          disable fork;
        end
      join
      // both accesses start on the edge that ends the reset
      @(negedge sif.clk);
      rif.rst_n = 0;
      source.idle();
      apb.idle();
      repeat ($urandom_range(2, 40)) @(negedge sif.clk);
      rif.rst_n = 1;
      new_model();
      foreach (data[ch]) data[ch] = 8'($urandom);
      fork
        apb.read(RegId, id, err, 1);
        source.send(0, 1, data, 1);
      join
      if (id !== `IZS_ID_VALUE || err) fail($sformatf("ID read in the first cycle after reset: %h, PSLVERR %0d", id, err));
    endtask

    task finish();
      bit [31:0] status;
      bit [31:0] value;
      longint wait_start;
      if (model_only) begin
        void'(model.apb_write(RegCmd, CmdStop));
        // Without a design every model job stands for its own summary.
        foreach (model.released[i]) begin
          model.evaluate(model.released[i]);
          sb.own_summary[model.released[i].name()] = 1;
          sb.note_pulses(model.released[i], records_of(model.released[i]));
          foreach (model.released[i].records[n])
            if (!model.released[i].records[n].data[0])
              sb.check_rows(model.released[i], model.released[i].records[n].data);
          sb.jobs_checked++;
          sb.cand_records += model.released[i].records.size() - 1;
          foreach (model.released[i].records[n])
            if (verbose) $display("  %s", model.released[i].records[n].show());
        end
        return;
      end
      // let ingest empty its FIFO so that STOP closes the frame the model closes
      repeat (2000 + 2 * frame_cycles) @(posedge sif.clk);
      reg_write(RegCmd, CmdStop);
      wait_start = cycle;
      do begin
        repeat (500) @(posedge sif.clk);
        reg_read(RegStatus, status);
      end while ((status[0] || status[3] || !status[4]) && cycle < wait_start + drain_limit);
      if (status[0] || status[3] || !status[4])
        fail($sformatf("not drained %0d cycles after STOP: STATUS %h", drain_limit, status));
      model.drain_end();
      // records of the last jobs may still sit in the sink
      repeat (2000) @(posedge sif.clk);
      reg_read(RegCntBase(0), value);
      if (value != model.cnt_dropped) fail($sformatf("CNT_DROPPED %0d, model %0d", value, model.cnt_dropped));
      reg_read(RegCntBase(1), value);
      if (value != model.cnt_short) fail($sformatf("CNT_SHORT %0d, model %0d", value, model.cnt_short));
      reg_read(RegCntBase(2), value);
      if (value != model.cnt_long) fail($sformatf("CNT_LONG %0d, model %0d", value, model.cnt_long));
      reg_read(RegCntBase(3), value);
      if (value != model.cnt_bad_beam) fail($sformatf("CNT_BAD_BEAM %0d, model %0d", value, model.cnt_bad_beam));
      reg_read(RegCntBase(4), value);
      if (value != model.cnt_missing) fail($sformatf("CNT_MISSING %0d, model %0d", value, model.cnt_missing));
      reg_read(RegCntBase(5), value);
      if (value != sb.shed_total) fail($sformatf("CNT_SHED %0d, blocks counted by SHED summaries %0d", value, sb.shed_total));
      reg_read(RegCntBase(6), value);
      if (value != mem.read_errors) fail($sformatf("CNT_RD_ERR %0d, injected %0d", value, mem.read_errors));
      reg_read(RegCntBase(7), value);
      if (value != mem.write_errors) fail($sformatf("CNT_WR_ERR %0d, injected %0d", value, mem.write_errors));
      reg_read(RegCntBase(8), value);
      if (value != sb.cand_records) fail($sformatf("CNT_CAND %0d, records seen %0d", value, sb.cand_records));
      reg_read(RegCntBase(9), value);
      if (value != sb.storm_summaries) fail($sformatf("CNT_STORM %0d, STORM summaries %0d", value, sb.storm_summaries));
      reg_read(RegCntBase(14), value);
      if (value != sb.job_summaries) fail($sformatf("CNT_JOBS %0d, job summaries %0d", value, sb.job_summaries));
      reg_read(16'h0030, value);
      if (value != model.frames_begun) fail($sformatf("FRAME_LO %0d, frames begun %0d", value, model.frames_begun));
      begin
        bit [6:0] want = 0;
        want[`IZS_IRQ_DROP] = model.cnt_dropped > 0;
        want[`IZS_IRQ_FRAMING] = model.cnt_short + model.cnt_long + model.cnt_bad_beam + model.cnt_missing > 0;
        want[`IZS_IRQ_SHED] = sb.shed_summaries > 0;
        want[`IZS_IRQ_AXI_ERR] = mem.read_errors + mem.write_errors > 0;
        want[`IZS_IRQ_STORM] = sb.storm_summaries > 0;
        want[`IZS_IRQ_STOPPED] = 1;
        want[`IZS_IRQ_COMMIT_DONE] = 1;
        reg_read(RegIrqStatus, value);
        if (value[6:0] != want) fail($sformatf("IRQ_STATUS %b, expected %b", value[6:0], want));
        if (irq_level() !== (value[6:0] != 0)) fail("irq does not follow IRQ_STATUS and IRQ_ENABLE");
      end
    endtask

    function automatic rec_q_t records_of(izs_job job);
      rec_q_t r;
      foreach (job.records[n]) r.push_back(job.records[n].data);
      return r;
    endfunction

    function logic irq_level();
      return rif.irq;
    endfunction

    function bit [15:0] RegCntBase(int n);
      return 16'h0040 + 16'(4 * n);
    endfunction

    // Conditions a directed test must reach, so that a quiet run does not pass.
    function void directed_checks();
      izs_job job;
      case (test)
        "lost_end": begin
          job = model.find_job(lost_beam, 0, 0);
          if (job == null || !job.any_live || job.live_count != model.active.live_count[lost_beam])
            fail("block with a lost last spectrum is not searched with the configured live rows");
        end
        "sum_fullscale":
          for (int p = 1; p < Passes; p++) begin
            if (!pass_en[p]) continue;
            $display("  largest level-2 value in pass %0d: %0d", p, sb.l2_max[p]);
            if (sb.l2_max[p] < (1 << 18)) fail($sformatf("pass %0d level 2 stayed below 2^18", p));
          end
        "pending_write":
          $display("  shadow writes refused on the activation edge %0d",
                   izs_tb_watch_pkg::shadow_write_at_activation);
        "cfg_change": begin
          job = model.find_job(0, 0, 1);
          if (job == null || !job.cfg_edge) fail("the mask change left no CFG_EDGE job");
          job = model.find_job(1, 0, 1);
          if (job == null || job.cfg_edge) fail("the beam with an unchanged mask has a CFG_EDGE job");
        end
        "edge256": begin
          bit seen = 0;
          foreach (model.released[i]) begin
            izs_job j = model.released[i];
            foreach (j.records[n])
              if (!j.records[n].data[0] && j.records[n].data[29:26] == 8 && j.records[n].data[FlagEdge])
                seen = 1;
          end
          if (!seen) fail("no width-256 candidate at a block edge");
        end
        "rows_mask", "rows_remap", "rows_dead": rows_checks();
        default:
          if (pass_test()) pass_checks();
          else cover_checks();
      endcase
    endfunction

    function void report();
      int found = 0;
      sb.final_check();
      foreach (sb.pulses[n]) begin
        if (sb.pulses[n].found) found++;
        else if (sb.pulses[n].must_find) fail($sformatf("missed %s", sb.pulses[n].show()));
        else $display("missed %s", sb.pulses[n].show());
      end
      $display("test %s: %0d beams, passes %b, %0d frames, %0d cycles", test, beams, pass_en, frames, cycle);
      if (verbose) $display("  level-2 beats of no known job %0d", sb.l2_unknown);
      $display("  level-1 words checked %0d (%0d without model data), level-2 samples %0d, trial 0 %0d",
               sb.l1_words, sb.l1_skipped, sb.l2_samples, sb.l2_trial0);
      $display("  jobs checked %0d of %0d released, candidates %0d, pulses found %0d of %0d",
               sb.jobs_checked, model.released.size(), sb.cand_records, found, sb.pulses.size());
      $display("  live rows by trial: %0d candidates checked, %0d of them in CFG_EDGE jobs (sweep %0d samples after the data start at the nearest), %0d in jobs of mixed live rows, %0d differ",
               sb.rows_checked, sb.rows_edge, sb.rows_gap, sb.rows_mixed, sb.rows_differ);
      if (sb.rows_straddle > 0)
        $display("  sweeps ending on a straddling sample %0d, %0d of them on live bits that differ from the job's",
                 sb.rows_straddle, sb.rows_straddle_moved);
      if (stall_until > 0) $display("  SHED summaries %0d", sb.shed_summaries);
      if (model.unwritten_starts > 0)
        $display("  blocks closed before their data start sample %0d", model.unwritten_starts);
      $display("  memory: %0d writes, %0d reads, %0d read errors injected, most reads outstanding %0d",
               mem.writes, mem.reads, mem.read_errors, mem.max_outstanding);
      if (sb.rows_checked != sb.cand_records)
        fail($sformatf("%0d candidates, %0d checked by their trial's live rows", sb.cand_records, sb.rows_checked));
      if (model_only) begin
        errors += sb.errors;
        return;
      end
      if (probe_bound == 0) fail("level-2 probe not bound: level-2 series and releases were not checked");
      // With every channel masked no job has level-2 data, and a beat of one fails on arrival.
      if (sb.l2_samples == 0 && sb.jobs_checked > 0 && !edge_test()) fail("no level-2 sample was checked");
      if (sb.jobs_checked == 0) fail("no job was checked");
      if (sb.l1_words == 0) fail("no level-1 word was checked in memory");
      errors += sb.errors + mem.errors + sink.errors + apb.errors;
    endfunction

    task run();
      configure();
      new_model();
      rif.rst_n = 0;
      source.idle();
      apb.idle();
      fork
        watchdog();
        mem.run();
        sink.run();
        consume();
      join_none
      repeat ($urandom_range(4, 30)) @(negedge sif.clk);
      rif.rst_n = 1;
      make_signal();
      if (reset_mid) begin
        bring_up();
        reset_in_traffic();
        make_signal();
      end
      bring_up();
      $display("[%0d] running: %0d beams, passes %b, %0d frames every %0d cycles", cycle, beams,
               pass_en, frames, frame_cycles);
      if (slverr) begin
        izs_tb_err_rule r = new();
        // one burst of trial region 5 of block 1's buffer of beam 0 pass 0
        r.lo = model.mem_base + 40'((1 * 32 + 5) << 16);
        r.hi = r.lo + 40'h0_FFFF;
        r.skip = $urandom_range(0, 20);
        mem.rules.push_back(r);
      end
      cover_setup();
      if (stall_until > 0) begin
        sink.hold = 1;
        fork
          begin
            wait (model.frame >= stall_until);
            sink.hold = 0;
          end
        join_none
      end
      if (test == "counters") counters_test();
      else if (control_test()) control_traffic();
      else if (is_cover_test()) cover_test();
      else if (rows_test()) rows_traffic();
      else if (pass_test()) pass_traffic();
      else traffic(frames);
      $display("[%0d] input sent, stopping", cycle);
      finish();
      $display("[%0d] drained", cycle);
      directed_checks();
      if (control_test()) control_checks();
      report();
    endtask

    `include "izs_tb_control.svh"
    `include "izs_tb_cover_tests.svh"
    `include "izs_tb_drain_tests.svh"
    `include "izs_tb_edge_tests.svh"
    `include "izs_tb_rows_tests.svh"
    `include "izs_tb_pass_tests.svh"
  endclass

endpackage
