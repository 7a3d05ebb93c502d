module tb_tree2;

  localparam int Rows = 1024;
  localparam int Samples = 2048;
  localparam int Subbands = 32;
  localparam int Tiles = 32;
  localparam int Outputs = 1024;
  localparam int SampleW = 20;
  localparam int Lanes = 8;
  localparam longint ComputeLimit = 5120 + 32;
  localparam longint PeriodLimit = 5800;  // tile turnaround with fill and drain
  localparam int LastPos = Samples - 1;
  localparam int Burst = 8;  // read burst in tile positions
  localparam int NumGroups = 4;
  localparam int GroupVend[NumGroups] = '{1024, 1031, 1536, 2047};
  // A tile over positions 0 to vend takes 5,120 x (vend + 1) / 2,048 cycles and a fixed
  // overhead: 16 cycles of prime steps, start and flush, as measured at vend 2,047, and up to
  // 7.5 cycles because each stage starts at a whole word of four positions.
  localparam longint ComputeCycles = 5120;
  localparam longint ComputeOverhead = 24;
  localparam int unsigned SampleMask = (1 << SampleW) - 1;

  // STIMULUS SETTINGS
  int unsigned seed;
  int jobs;
  int tiles_per_job;
  int fill_rate;  // percent of cycles with a fill beat
  int ready_rate;  // percent of cycles with l2_ready
  int fast_tiles;  // leading tiles run at full fill and ready rate
  int reset_mid;  // a second reset lands in mid-traffic
  int vend_group;  // leading tiles per vend of GroupVend, 0 for none
  int vend_mix;  // other tiles take a random vend, else 2,047

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic f_valid;
  logic [10:0] f_pos;
  logic f_half;
  logic [255:0] f_data;
  logic f_done;
  logic [3:0] td_tag;
  logic [4:0] td_tile;
  logic td_last_tile;
  logic td_rd_err;
  logic [11:0] td_vend;
  logic t2_lo_free;
  logic t2_hi_free;
  logic [6:0] t2_hi_limit;
  logic l2_valid;
  logic l2_ready;
  logic [3:0] l2_tag;
  logic [4:0] l2_tile;
  logic [1:0] l2_round;
  logic [9:0] l2_pos;
  logic l2_first;
  logic l2_last;
  logic [159:0] l2_data;
  logic l2_rd_err;
  logic l2_last_tile;
  logic busy_tree2;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  izs_tree2 dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .f_valid     (f_valid),
      .f_pos       (f_pos),
      .f_half      (f_half),
      .f_data      (f_data),
      .f_done      (f_done),
      .td_tag      (td_tag),
      .td_tile     (td_tile),
      .td_last_tile(td_last_tile),
      .td_rd_err   (td_rd_err),
      .td_vend     (td_vend),
      .t2_lo_free  (t2_lo_free),
      .t2_hi_free  (t2_hi_free),
      .t2_hi_limit (t2_hi_limit),
      .l2_valid    (l2_valid),
      .l2_ready    (l2_ready),
      .l2_tag      (l2_tag),
      .l2_tile     (l2_tile),
      .l2_round    (l2_round),
      .l2_pos      (l2_pos),
      .l2_first    (l2_first),
      .l2_last     (l2_last),
      .l2_data     (l2_data),
      .l2_rd_err   (l2_rd_err),
      .l2_last_tile(l2_last_tile),
      .busy_tree2  (busy_tree2)
  );

  // REFERENCE MODEL
  // The full 10-stage tree over 1,024 rows, straight from the convention: stage k merges
  // groups of 2^(k-1) rows and out_T(tau) = lower_t(tau) + upper_t(tau - ceil(T/2)),
  // t = T >> 1, with zero history before tau = 0. Row r of the work array holds trial
  // (r mod 2^k) of its group, so after stage 5 row 32q + j is subband trial L1[q][j].
  int unsigned work[2][Rows*Samples];
  int unsigned level1[2][Tiles*Subbands*Samples];  // [slot][j][q][t]
  int unsigned expected[2][Rows*Outputs];  // [slot][T][s]

  task automatic build_job(input int slot);
    int src;
    int size;
    int half;
    int base;
    int shift;
    int lower;
    int upper;
    int kind;
    int unsigned value;
    for (int row = 0; row < Rows; row++) begin
      kind = $urandom_range(0, 9);
      for (int t = 0; t < Samples; t++) begin
        if (kind < 6) value = $urandom_range(0, 1023);
        else if (kind < 8) value = ($urandom_range(0, 15) == 0) ? 0 : 1023;
        else value = ($urandom_range(0, 63) == 0) ? $urandom_range(1, 1023) : 0;
        work[0][row*Samples+t] = value;
      end
    end
    src = 0;
    for (int stage = 1; stage <= 10; stage++) begin
      size = 1 << stage;
      half = size >> 1;
      for (base = 0; base < Rows; base += size) begin
        for (int trial = 0; trial < size; trial++) begin
          shift = (trial + 1) >> 1;
          lower = (base + (trial >> 1)) * Samples;
          upper = (base + half + (trial >> 1)) * Samples;
          for (int t = 0; t < Samples; t++) begin
            value = work[src][lower+t];
            if (t >= shift) value += work[src][upper+t-shift];
            work[1-src][(base+trial)*Samples+t] = value & SampleMask;
          end
        end
      end
      src = 1 - src;
      if (stage == 5) begin
        for (int j = 0; j < Tiles; j++) begin
          for (int q = 0; q < Subbands; q++) begin
            for (int t = 0; t < Samples; t++) begin
              level1[slot][(j*Subbands+q)*Samples+t] = work[src][(32*q+j)*Samples+t];
            end
          end
        end
      end
    end
    for (int trial = 0; trial < Rows; trial++) begin
      for (int s = 0; s < Outputs; s++) begin
        expected[slot][trial*Outputs+s] = work[src][trial*Samples+Outputs+s];
      end
    end
  endtask

  // TILE LIST
  typedef struct {
    int job;
    int tile;
    logic [3:0] tag;
    logic rd_err;
    logic last_tile;
    int vend;
  } tile_t;

  tile_t tile_list[$];
  int jobs_built;
  int tiles_out;
  int errors;
  longint cycle;

  function automatic int random_vend();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 20) return LastPos;
    if (pick < 35) return Outputs;
    if (pick < 50) return $urandom_range(Outputs, Outputs + 2 * Burst);
    if (pick < 60) return $urandom_range(Outputs / Burst, Samples / Burst - 1) * Burst + Burst - 1;
    return $urandom_range(Outputs, LastPos);
  endfunction

  task automatic make_tile_list();
    int order[Tiles];
    int pick;
    int swap;
    int group;
    for (int job = 0; job < jobs; job++) begin
      for (int j = 0; j < Tiles; j++) order[j] = j;
      for (int j = Tiles - 1; j > 0; j--) begin
        pick = $urandom_range(0, j);
        swap = order[j];
        order[j] = order[pick];
        order[pick] = swap;
      end
      // the first job always covers tiles 0 and 31
      if (job == 0 && tiles_per_job < Tiles) begin
        for (int j = 0; j < Tiles; j++) begin
          if (order[j] == 0) begin
            order[j] = order[0];
            order[0] = 0;
          end
        end
        for (int j = 1; j < Tiles; j++) begin
          if (order[j] == 31) begin
            order[j] = order[1];
            order[1] = 31;
          end
        end
      end
      for (int n = 0; n < tiles_per_job; n++) begin
        tile_t entry;
        entry.job = job;
        entry.tile = order[n];
        entry.tag = 4'($urandom_range(0, 15));
        entry.rd_err = $urandom_range(0, 7) == 0;
        entry.last_tile = n == tiles_per_job - 1;
        group = tile_list.size() / (vend_group > 0 ? vend_group : 1);
        if (vend_group > 0 && group < NumGroups) entry.vend = GroupVend[group];
        else if (vend_mix != 0) entry.vend = random_vend();
        else entry.vend = LastPos;
        tile_list.push_back(entry);
      end
    end
  endtask

  // FILL DRIVER
  // Beats of a tile go out in a random order, as rdma delivers them by read ID, each half
  // only while its free level is high. Upper read bursts below the limit may also go out
  // before the upper level rises, in burst order, except the tile's last burst. Positions from
  // vend rounded up to a whole read burst to 2,047 are not written and keep an older tile.
  int fill_index;
  int beats_lo[$];
  int beats_hi[$];  // upper beats in burst order, not yet allowed
  int hi_pool[$];  // upper beats allowed, taken in a random order

  task automatic shuffle(ref int beats[$]);
    int pick;
    int swap;
    for (int n = beats.size() - 1; n > 0; n--) begin
      pick = $urandom_range(0, n);
      swap = beats[n];
      beats[n] = beats[pick];
      beats[pick] = swap;
    end
  endtask

  function automatic int upper_group(input int beat);
    return ((beat >> 1) - Outputs) / Burst;
  endfunction

  task automatic fill_tiles();
    tile_t entry;
    int slot;
    int beat;
    int pos;
    int half;
    int fill_end;
    int last_group;
    int allowed;
    int pick;
    for (fill_index = 0; fill_index < tile_list.size(); fill_index++) begin
      entry = tile_list[fill_index];
      slot  = entry.job % 2;
      if (entry.job >= jobs_built) begin
        // the slot of job n - 2 is reused only once its outputs are all checked
        while (tiles_out < (entry.job - 1) * tiles_per_job) @(negedge clk);
        build_job(slot);
        jobs_built = entry.job + 1;
      end
      beats_lo.delete();
      beats_hi.delete();
      hi_pool.delete();
      fill_end = (entry.vend / Burst) * Burst + Burst - 1;
      last_group = (fill_end + 1 - Outputs) / Burst - 1;
      for (int n = 0; n < 2 * (fill_end + 1); n++) begin
        if (n < Samples) beats_lo.push_back(n);
        else beats_hi.push_back(n);
      end
      shuffle(beats_lo);
      while (beats_lo.size() + beats_hi.size() + hi_pool.size() > 0) begin
        @(negedge clk);
        f_valid = 1'b0;
        allowed = t2_hi_free ? last_group + 1 : int'(t2_hi_limit);
        if (!t2_hi_free && allowed > last_group) allowed = last_group;
        while (beats_hi.size() > 0 && upper_group(beats_hi[0]) < allowed) begin
          hi_pool.push_back(beats_hi.pop_front());
        end
        if (fill_index < fast_tiles || $urandom_range(1, 100) <= fill_rate) begin
          if (beats_lo.size() > 0 && t2_lo_free &&
              !(hi_pool.size() > 0 && $urandom_range(0, 1) == 1)) begin
            beat = beats_lo.pop_back();
          end else if (hi_pool.size() > 0) begin
            pick = $urandom_range(0, hi_pool.size() - 1);
            beat = hi_pool[pick];
            hi_pool[pick] = hi_pool[hi_pool.size()-1];
            void'(hi_pool.pop_back());
          end else begin
            continue;
          end
          pos = beat >> 1;
          half = beat & 1;
          f_valid = 1'b1;
          f_pos = 11'(pos);
          f_half = half[0];
          for (int q = 0; q < 16; q++) begin
            f_data[16*q+:16] = 16'(level1[slot][(entry.tile*Subbands+16*half+q)*Samples+pos]);
          end
        end
      end
      @(negedge clk);
      f_valid = 1'b0;
      f_data  = 'x;
      repeat ($urandom_range(0, 2)) @(negedge clk);
      f_done = 1'b1;
      td_tag = entry.tag;
      td_tile = 5'(entry.tile);
      td_last_tile = entry.last_tile;
      td_rd_err = entry.rd_err;
      td_vend = 12'(entry.vend);
      @(negedge clk);
      f_done  = 1'b0;
      td_tag  = 'x;
      td_tile = 'x;
      td_vend = 'x;
    end
  endtask

  // BACKPRESSURE
  int stall_left;

  always @(negedge clk) begin
    if (tiles_out < fast_tiles) begin
      l2_ready <= 1'b1;
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      l2_ready   <= 1'b0;
    end else if ($urandom_range(0, 999) == 0) begin
      stall_left <= $urandom_range(50, 3000);
      l2_ready   <= 1'b0;
    end else begin
      l2_ready <= $urandom_range(1, 100) <= ready_rate;
    end
  end

  // OUTPUT CHECK
  int out_round;
  int out_pos;
  int shown;

  always @(posedge clk) begin
    tile_t entry;
    int slot;
    int trial;
    int round_end;
    logic [SampleW-1:0] want;
    if (rst_n && l2_valid && l2_ready) begin
      if (tiles_out >= tile_list.size()) begin
        $error("tree2 tb: output beyond the last tile");
        errors++;
      end else begin
        entry = tile_list[tiles_out];
        slot  = entry.job % 2;
        round_end = entry.vend - Outputs;
        if (l2_tag !== entry.tag || l2_tile !== 5'(entry.tile) || l2_rd_err !== entry.rd_err ||
            l2_last_tile !== entry.last_tile || l2_round !== 2'(out_round) ||
            l2_pos !== 10'(out_pos) || l2_first !== (out_pos == 0) ||
            l2_last !== (out_pos == round_end)) begin
          errors++;
          if (shown < 20) begin
            shown++;
            $error(
                "tree2 tb: tile %0d header tag %0d tile %0d round %0d pos %0d first %0b last %0b, want tag %0d tile %0d round %0d pos %0d",
                tiles_out, l2_tag, l2_tile, l2_round, l2_pos, l2_first, l2_last, entry.tag,
                entry.tile, out_round, out_pos);
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          trial = 32 * entry.tile + 8 * out_round + lane;
          want  = SampleW'(expected[slot][trial*Outputs+out_pos]);
          if (l2_data[SampleW*lane+:SampleW] !== want) begin
            errors++;
            if (shown < 20) begin
              shown++;
              $error("tree2 tb: trial %0d sample %0d got %0d want %0d", trial, out_pos,
                     l2_data[SampleW*lane+:SampleW], want);
            end
          end
        end
        if (out_pos == round_end) begin
          out_pos = 0;
          if (out_round == 3) begin
            out_round = 0;
            tiles_out++;
          end else begin
            out_round++;
          end
        end else begin
          out_pos++;
        end
      end
    end
  end

  // THROUGHPUT
  longint overlap_beats;  // fill beats written into the buffer being drained
  longint busy_cycles;
  int computes;
  longint start_cycle[$];
  longint compute_length[$];
  logic busy_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      busy_seen <= busy_tree2;
      if (busy_tree2) busy_cycles <= busy_cycles + 1;
      if (dut.fill_valid_reg && dut.fill_buf_reg == dut.drain_buf_reg && !dut.drain_idle) begin
        overlap_beats <= overlap_beats + 1;
      end
      if (busy_tree2 && !busy_seen) begin
        computes <= computes + 1;
        start_cycle.push_back(cycle);
      end
      if (!busy_tree2 && busy_seen && start_cycle.size() > compute_length.size()) begin
        compute_length.push_back(cycle - start_cycle[compute_length.size()]);
      end
    end
  end

  // MAIN
  longint watchdog;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 1;
    if (!$value$plusargs("TILES=%d", tiles_per_job)) tiles_per_job = 4;
    if (!$value$plusargs("FILL_RATE=%d", fill_rate)) fill_rate = 70;
    if (!$value$plusargs("READY_RATE=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("FAST_TILES=%d", fast_tiles)) fast_tiles = 0;
    if (!$value$plusargs("RESET_MID=%d", reset_mid)) reset_mid = 0;
    if (!$value$plusargs("VEND_GROUP=%d", vend_group)) vend_group = 0;
    if (!$value$plusargs("VEND_MIX=%d", vend_mix)) vend_mix = 0;
    void'($urandom(seed));
    $display("tree2 tb: seed %0d, %0d jobs of %0d tiles, fill %0d%%, ready %0d%%", seed, jobs,
             tiles_per_job, fill_rate, ready_rate);

    errors = 0;
    shown = 0;
    tiles_out = 0;
    jobs_built = 0;
    out_round = 0;
    out_pos = 0;
    busy_cycles = 0;
    computes = 0;
    overlap_beats = 0;
    cycle = 0;
    stall_left = 0;
    busy_seen = 1'b0;
    rst_n = 1'b0;
    f_valid = 1'b0;
    f_done = 1'b0;
    f_pos = '0;
    f_half = 1'b0;
    f_data = '0;
    td_tag = '0;
    td_tile = '0;
    td_last_tile = 1'b0;
    td_rd_err = 1'b0;
    td_vend = 12'(LastPos);
    l2_ready = 1'b0;
    make_tile_list();
    watchdog = 64'(tile_list.size()) * 64'(fast_tiles > 0 ? 12000 : 30000) + 100000;

    repeat ($urandom_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;

    if (reset_mid != 0) begin
      reset_in_traffic($urandom_range(2000, 30000));
    end

    fork
      fill_tiles();
      begin
        while (tiles_out < tile_list.size() && cycle < watchdog) @(negedge clk);
      end
    join_any
    while (tiles_out < tile_list.size() && cycle < watchdog) @(negedge clk);
    repeat (20) @(negedge clk);

    if (cycle >= watchdog) begin
      $error("tree2 tb: watchdog after %0d cycles, %0d of %0d tiles out", cycle, tiles_out,
             tile_list.size());
      errors++;
    end
    if (l2_valid || busy_tree2) begin
      $error("tree2 tb: engine not idle at the end");
      errors++;
    end
    if (computes != tile_list.size()) begin
      $error("tree2 tb: %0d compute runs for %0d tiles", computes, tile_list.size());
      errors++;
    end
    report_throughput();
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED (%0d tiles, %0d cycles)", tile_list.size(), cycle);
    else $display("TEST FAILED (%0d errors, %0d assertion failures)", errors, izs_check_pkg::failures);
    $finish;
  end

  // RESET IN TRAFFIC
  // The fill stops wherever it is, the engine is reset and the whole tile list runs again
  // on newly built jobs, so nothing from before the reset may come out.
  task automatic reset_in_traffic(input int cycles);
    fork
      fill_tiles();
    join_none
    repeat (cycles) @(negedge clk);
    disable fork;
    $display("tree2 tb: reset after %0d cycles, %0d tiles out, busy %0b", cycles, tiles_out,
             busy_tree2);
    f_valid = 1'b0;
    f_done  = 1'b0;
    rst_n   = 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    tiles_out = 0;
    out_round = 0;
    out_pos = 0;
    jobs_built = 0;
    computes = 0;
    busy_cycles = 0;
    start_cycle.delete();
    compute_length.delete();
    rst_n = 1'b1;
  endtask

  // RESET OUTPUTS
  logic reset_seen;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (reset_seen && !rst_n && (l2_valid || t2_lo_free || t2_hi_free || busy_tree2)) begin
      $error("tree2 tb: output active during reset");
      errors++;
    end
  end

  task automatic report_throughput();
    longint per_tile;
    longint period;
    longint best;
    per_tile = computes > 0 ? busy_cycles / longint'(computes) : 0;
    $display("tree2 tb: compute %0d cycles per tile (%0d busy cycles, %0d tiles)", per_tile,
             busy_cycles, computes);
    $display("tree2 tb: %0d fill beats written into a buffer while it drained", overlap_beats);
    if (tile_list.size() >= 3 && overlap_beats == 0) begin
      $error("tree2 tb: fill and drain never overlapped");
      errors++;
    end
    if (per_tile > ComputeLimit) begin
      $error("tree2 tb: compute takes %0d cycles per tile, limit %0d", per_tile, ComputeLimit);
      errors++;
    end
    if (fast_tiles > 2 && start_cycle.size() >= fast_tiles) begin
      period = (start_cycle[fast_tiles-1] - start_cycle[1]) / longint'(fast_tiles - 2);
      best   = start_cycle[2] - start_cycle[1];
      for (int n = 2; n < fast_tiles; n++) begin
        if (start_cycle[n] - start_cycle[n-1] < best) best = start_cycle[n] - start_cycle[n-1];
      end
      $display("tree2 tb: tile period at full fill and ready rate %0d cycles (shortest %0d)",
               period, best);
      if (period > PeriodLimit) begin
        $error("tree2 tb: tile period %0d cycles, limit %0d", period, PeriodLimit);
        errors++;
      end
    end
    report_valid_range();
  endtask

  // VALID RANGE FIGURES
  // Every compute run is held to its vend. The tile period of a vend group is taken at full
  // fill and ready rate from its third tile on, once fill and drain hold the same vend, and
  // is held to the whole-tile period limit in proportion to the valid length.
  function automatic longint compute_bound(input int vend);
    return ComputeCycles * (longint'(vend) + 64'd1) / longint'(Samples) + ComputeOverhead;
  endfunction

  function automatic longint period_bound(input int vend);
    return PeriodLimit * (longint'(vend) + 64'd1) / longint'(Samples);
  endfunction

  task automatic report_valid_range();
    int vend;
    int first;
    int last;
    longint worst;
    longint shortest;
    longint longest;
    longint period;
    if (compute_length.size() != tile_list.size()) begin
      $error("tree2 tb: %0d compute lengths for %0d tiles", compute_length.size(),
             tile_list.size());
      errors++;
    end
    worst = -ComputeOverhead;
    for (int n = 0; n < compute_length.size() && n < tile_list.size(); n++) begin
      vend = tile_list[n].vend;
      if (compute_length[n] * Samples > ComputeCycles * (longint'(vend) + 64'd1) +
          ComputeOverhead * Samples) begin
        $error("tree2 tb: tile %0d with vend %0d computes in %0d cycles, limit %0d", n, vend,
               compute_length[n], compute_bound(vend));
        errors++;
      end
      if (compute_length[n] - compute_bound(vend) > worst) begin
        worst = compute_length[n] - compute_bound(vend);
      end
    end
    $display("tree2 tb: compute limit 5120 x (vend + 1) / 2048 + %0d, closest tile %0d cycles under it",
             ComputeOverhead, -worst);
    if (vend_group == 0) return;
    for (int group = 0; group < NumGroups; group++) begin
      first = group * vend_group;
      last = first + vend_group - 1;
      if (last >= compute_length.size()) break;
      vend = GroupVend[group];
      shortest = compute_length[first];
      longest = compute_length[first];
      for (int n = first; n <= last; n++) begin
        if (compute_length[n] < shortest) shortest = compute_length[n];
        if (compute_length[n] > longest) longest = compute_length[n];
      end
      period = 0;
      if (vend_group > 3 && last < fast_tiles) begin
        period = (start_cycle[last] - start_cycle[first+2]) / (longint'(vend_group) - 64'd3);
      end
      $display(
          "tree2 tb: vend %0d (%0d valid outputs): compute %0d to %0d cycles (limit %0d), tile period %0d cycles (limit %0d)",
          vend, vend - Outputs + 1, shortest, longest, compute_bound(vend), period,
          period_bound(vend));
      if (period == 0) begin
        $error("tree2 tb: no tile period measured for vend %0d", vend);
        errors++;
      end else if (period > period_bound(vend)) begin
        $error("tree2 tb: tile period %0d cycles at vend %0d, limit %0d", period, vend,
               period_bound(vend));
        errors++;
      end
    end
  endtask

endmodule
