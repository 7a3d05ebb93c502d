// Directed tests of frames placed at the edges of their arrival intervals, methods of izs_tb_env.

    // Frame k may arrive anywhere in the k-th interval after the first frame's first beat, so a
    // frame at the end of its interval and the next one at the start of its own come as one
    // burst of two frames at line rate. Every beam has every channel masked, so every job sends
    // its summary only and the run stays short.
    localparam int EdgeInterval = 31_457;  // cycles of one sample time
    localparam int EdgeBeams = 64;
    localparam int EdgeFirstDelay = 110;  // cycles from RUN to the first beat of frame 0
    localparam int EdgeFrames = 6;
    localparam int EdgeLateGap = 56;  // cycles from the end of frame 1 to the end of its interval
    localparam int EdgeEarlyGap = 8;  // cycles from the start of interval 2 to frame 2

    // offsets of each frame's first beat in its own interval, -1 for a random one
    int edge_offset[EdgeFrames];
    longint edge_clock = 0;
    longint edge_first_at[EdgeFrames];
    longint edge_last_at[EdgeFrames];
    int edge_drops[EdgeFrames];
    int edge_beats = 0;
    bit [31:0] edge_dropped = 0;
    bit [31:0] edge_irq = 0;

    function bit edge_test();
      return test inside {"frame_edges", "frame_edges_six"};
    endfunction

    // SCENARIO
    function void edge_configure();
      int frame_beats = SpecBeats * max_beams;
      int late = EdgeInterval - frame_beats;
      if (max_beams != EdgeBeams)
        fail($sformatf("%s needs MAX_BEAMS %0d, the build has %0d", test, EdgeBeams, max_beams));
      beams = max_beams;
      pass_en = test == "frame_edges_six" ? 6'b111111 : 6'b000001;
      pulses = 0;
      dead_pct = 100;
      strict_l1 = 1;
      frames = EdgeFrames;
      frame_cycles = EdgeInterval;

      // The second pair meets at the interval edge, so 128 spectra come without a gap.
      edge_offset[0] = 0;
      edge_offset[1] = late - EdgeLateGap;
      edge_offset[2] = EdgeEarlyGap;
      edge_offset[3] = late;
      edge_offset[4] = 0;
      edge_offset[5] = -1;
    endfunction

    // Counts edges, dates the first and last beat of every frame and gives each drop pulse to
    // the frame of the last beat. The pulse comes within two cycles of its spectrum's first
    // beat, well inside the spectrum.
    task edge_monitor();
      int frame_beats = SpecBeats * beams;
      int drops_seen = 0;
      forever begin
        @(posedge sif.clk);
        edge_clock++;
        if (drop_arrivals != drops_seen && edge_beats > 0 && (edge_beats - 1) / frame_beats < EdgeFrames)
          edge_drops[(edge_beats-1)/frame_beats] += drop_arrivals - drops_seen;
        drops_seen = drop_arrivals;
        if (sif.tvalid === 1 && sif.tready === 1) begin
          int f = edge_beats / frame_beats;
          if (f < EdgeFrames) begin
            if (edge_beats % frame_beats == 0) edge_first_at[f] = edge_clock;
            edge_last_at[f] = edge_clock;
          end
          edge_beats++;
        end
      end
    endtask

    // The source drives on the falling edge, so a frame whose first beat is due on edge n
    // starts after edge n - 1. Its spectra follow one another with no idle cycle.
    task edge_frame(longint at);
      longint t = model.frame + 1;
      while (edge_clock < at - 1) @(negedge sif.clk);
      for (int b = 0; b < beams; b++) begin
        byte unsigned data[Channels];
        gen.spectrum(b, t, data);
        source.send(b, SpecBeats, data, 1);
        model.spectrum(b, SpecBeats, data);
      end
    endtask

    task edge_traffic();
      int frame_beats = SpecBeats * beams;
      longint first;
      mem.latency = 20;
      mem.jitter = 20;
      mem.write_latency = 20;
      mem.aw_ready_pct = 100;
      mem.w_ready_pct = 100;
      mem.ar_ready_pct = 100;
      mem.r_valid_pct = 100;
      mem.b_valid_pct = 100;
      sink.ready_pct = 100;
      sink.stall_pct = 0;
      fork
        edge_monitor();
      join_none
      @(negedge sif.clk);
      first = edge_clock + EdgeFirstDelay;
      for (int f = 0; f < EdgeFrames; f++) begin
        int offset = edge_offset[f];
        if (offset < 0) offset = $urandom_range(0, EdgeInterval - frame_beats);
        edge_frame(first + longint'(f) * EdgeInterval + offset);
      end
      reg_read(RegCntBase(0), edge_dropped);
      reg_read(RegIrqStatus, edge_irq);
      $display("[%0d] %0d frames sent, CNT_DROPPED %0d, IRQ_STATUS %b", cycle, EdgeFrames, edge_dropped,
               edge_irq[6:0]);
    endtask

    // Frame k must lie in the k-th interval after the first beat of frame 0.
    function void edge_checks();
      longint first = edge_first_at[0];
      bit any_live = 0;
      for (int f = 0; f < EdgeFrames; f++) begin
        longint lo = first + longint'(f) * EdgeInterval;
        longint hi = lo + EdgeInterval - 1;
        $display("  frame %0d: beats %0d to %0d of interval %0d to %0d, %0d spectra dropped on arrival", f,
                 edge_first_at[f] - first, edge_last_at[f] - first, lo - first, hi - first, edge_drops[f]);
        if (edge_first_at[f] < lo || edge_last_at[f] > hi)
          fail($sformatf("frame %0d sent on edges %0d to %0d, outside its interval %0d to %0d", f,
                         edge_first_at[f] - first, edge_last_at[f] - first, lo - first, hi - first));
        if (edge_last_at[f] - edge_first_at[f] != SpecBeats * beams - 1)
          fail($sformatf("frame %0d took %0d edges, not one beat per edge", f,
                         edge_last_at[f] - edge_first_at[f] + 1));
      end
      if (edge_first_at[2] - edge_last_at[1] != EdgeLateGap + EdgeEarlyGap + 1 ||
          edge_first_at[4] - edge_last_at[3] != 1)
        fail($sformatf("frames 1 and 2 %0d edges apart, frames 3 and 4 %0d, the edges were missed",
                       edge_first_at[2] - edge_last_at[1], edge_first_at[4] - edge_last_at[3]));
      if (edge_beats != SpecBeats * beams * EdgeFrames)
        fail($sformatf("%0d beats sent, %0d expected", edge_beats, SpecBeats * beams * EdgeFrames));

      $display("  spectra dropped on arrival %0d, drop events %0d", drop_arrivals, drop_events);
      if (edge_dropped != 0) fail($sformatf("CNT_DROPPED %0d after frames inside their intervals", edge_dropped));
      if (edge_irq[`IZS_IRQ_DROP]) fail("IRQ_STATUS.DROP set after frames inside their intervals");
      if (drop_arrivals != 0 || drop_events != 0)
        fail($sformatf("ingest dropped %0d spectra on arrival with %0d drop events", drop_arrivals, drop_events));
      if (model.cnt_missing != 0) fail($sformatf("the model counts %0d missing spectra", model.cnt_missing));
      if (model.frames_begun != EdgeFrames)
        fail($sformatf("the model began %0d frames, %0d sent", model.frames_begun, EdgeFrames));

      // Every job is skipped for want of a live row and sends its summary only.
      foreach (model.released[i]) if (model.released[i].any_live) any_live = 1;
      if (any_live) fail("a job has live rows with every channel masked");
      if (model.released.find(job) with (job.pass == 0).size() != beams)
        fail($sformatf("the model released %0d pass-0 jobs for %0d beams",
                       model.released.find(job) with (job.pass == 0).size(), beams));
      if (sb.jobs_checked != model.released.size())
        fail($sformatf("%0d of %0d jobs checked by their summaries", sb.jobs_checked, model.released.size()));
    endfunction
