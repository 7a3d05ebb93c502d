    // CONTROL TESTS
    // Spectra lost inside ingest, STOP drains and a kill with reads outstanding. This file is
    // included in the body of izs_tb_env.

    // Cycles waited after TLAST, outside and around a write stall. A drop is tied to its
    // spectrum on arrival, and the waits only pace the input.
    localparam int DropWindow = 32;
    localparam int LossWindow = 1000;
    localparam int DrainSlack = 2;  // cycles a status bit may trail the last record
    localparam longint StopBound = 48_318_382;  // 1.5 native block periods

    // scenario
    int lose_from = -1;  // frame at which the memory write channel is held
    int lose_frames = 0;
    int hold_from = -1;  // frames in which the output is held
    int hold_until = -1;
    int reopen_hold_from = -1;  // frame from which reads of slot 0 wait for its next write
    int stop_hold = 0;  // cycles the output stays held after STOP
    int stop_write_hold = 0;  // cycles the memory write channel stays held after STOP
    int group_hold = 0;  // cycles the output is held after each group once released

    // monitor
    longint ctl_cycle = 0;
    longint last_record_at = -1;
    longint last_group_at = -1;
    longint stop_at = -1;
    longint marked_beat_at = -1;
    bit mark_beat = 0;
    longint last_first_beat = -1;
    int drop_seen = 0;
    int drop_offset_min = 1 << 30;
    int drop_offset_max = -1;
    int spectra_lost = 0;
    int drops_outside = 0;
    longint first_lost_frame = -1;
    longint last_lost_frame = -1;

    // drain results
    longint drained_at = -1;
    longint stopped_at = -1;
    longint ended_at = -1;
    longint released_at = -1;
    int sheds_before_stop = 0;
    int shed_summaries_at_stop = 0;
    int group_holds = 0;

    function bit control_test();
      if (test inside {"stop_open", "drop_stray"}) return 1;
      if (drop_run_test()) return 1;
      if (test inside {"carry_hold"}) return 1;
      if (drain_test()) return 1;
      if (edge_test()) return 1;
      return test inside {"desc_loss", "stop_frame", "stop_shed", "stop_held", "kill_half", "bresp_hold",
                          "carry_err_late"};
    endfunction

    function void configure_control();
      if (beams < 2) beams = 2;
      case (test)
        "desc_loss": begin
          frames = 2200;
          lose_from = 600;
          lose_frames = 30;
        end
        // STOP meets the first beat of frame 1,024
        "stop_frame": begin
          pass_en = 6'b000011;
          frames = Block;
        end
        // soft sheds need a job overdue at boundary 3,072
        "stop_shed": begin
          frames = 3200;
          hold_from = 0;
          hold_until = frames + 1;
          stop_hold = 100_000;
          group_hold = 6000;
          allow_shed = 1;
        end
        // every job done before STOP, then neither records nor the last bursts can leave
        "stop_held": begin
          frames = 1100;
          stop_hold = 400_000;
          stop_write_hold = 20_000;
        end
        // Block 0's jobs finish, block 1's wait at the output, and the one running when block 4
        // opens is killed, since it still holds slot 0. Reads of slot 0 issued after the output
        // is released wait in memory until the writer's first burst of block 4 to the same
        // buffer, so the write meets them whichever beam's job runs then.
        "kill_half": begin
          frames = 4400;
          hold_from = Block + 500;
          hold_until = 4 * Block - 40;
          reopen_hold_from = 4 * Block - 40;
          allow_shed = 1;
        end
        // a read of job 1 held across the OPEN of block 4, which follows STOP
        "stop_open": begin
          beams = 1;
          pass_en = 6'b000001;
          frames = 4 * Block;
          frame_cycles = 400;
          allow_shed = 1;
        end
        // a stray beam above BEAMS inside a run of dropped slots
        "drop_stray": begin
          beams = max_beams / 2;
          frames = 1300;
          lose_from = 600;
          lose_frames = 30;
        end
        // block 1's last write response returns 100 frames after block 4 opens in slot 0
        "bresp_hold": begin
          beams = 1;
          frames = 4 * Block + 300;
          frame_cycles = 400;
          allow_shed = 1;
        end
        // job 3's last tile waits until job 4 is queued, then its carry write of trial 1,020 fails
        "carry_err_late": begin
          beams = 1;
          frames = 5 * Block + 100;
          frame_cycles = 400;
          allow_shed = 1;
        end
        "drop_stop", "drop_beams", "reopen", "commit_frame0": configure_drop_run();
        // each job's last tile waits for the next job, so jobs of the stream run back to back
        "carry_hold": begin
          beams = 1;
          pass_en = 6'b000001;
          frames = 7 * Block + 100;
          frame_cycles = 300;
        end
        default: ;
      endcase
    endfunction

    // Edges counted here date records, STOP and marked beats alike.
    task control_monitor();
      forever begin
        @(posedge sif.clk);
        ctl_cycle++;
        if (cif.tvalid === 1 && cif.tready === 1) begin
          last_record_at = ctl_cycle;
          if (cif.tlast === 1) last_group_at = ctl_cycle;
          if (cif.tlast === 1 && verbose)
            $display("[%0d] edge %0d: %s summary of beam %0d pass %0d block %0d", cycle, ctl_cycle,
                     cif.tdata[FlagShed] ? "SHED" : "job", cif.tdata[13:8], cif.tdata[125:123],
                     cif.tdata[111:80]);
        end
        if (pif.psel === 1 && pif.penable === 1 && pif.pready === 1 && pif.pwrite === 1 &&
            pif.pslverr !== 1 && pif.paddr == RegCmd && pif.pwdata == CmdStop)
          stop_at = ctl_cycle;
        if (sif.tvalid === 1 && sif.tready === 1 && mark_beat) begin
          marked_beat_at = ctl_cycle;
          last_first_beat = ctl_cycle;
          mark_beat = 0;
        end
        if (drop_events != drop_seen) begin
          int offset = int'(ctl_cycle - last_first_beat);
          int owed = drop_arrivals - drop_seen;  // spectra dropped on arrival with no event yet
          int unowed = drop_events - drop_seen - (owed > 0 ? owed : 0);
          if (unowed > 0) drops_outside += unowed;
          if (verbose) $display("[%0d] drop event %0d cycles after the first beat%s", cycle, offset,
                                unowed > 0 ? ", with no dropped spectrum waiting" : "");
          drop_seen = drop_events;
          if (offset < drop_offset_min) drop_offset_min = offset;
          if (offset > drop_offset_max) drop_offset_max = offset;
        end
      end
    endtask

    task control_traffic();
      fork
        control_monitor();
      join_none
      mem.buf_lo = model.mem_base;
      mem.buf_hi = model.mem_base + 40'(max_beams) * (40'd1 << 25);
      if (hold_from >= 0)
        fork
          begin
            wait (model.frame >= hold_from);
            sink.hold = 1;
            wait (model.frame >= hold_until);
            sink.hold = 0;
          end
        join_none
      if (reopen_hold_from >= 0)
        fork
          begin
            wait (model.frame >= reopen_hold_from);
            for (int b = 0; b < beams; b++) mem.hold_buffers.push_back(mem.buffer_key(b, 0, 0));
            if (verbose) begin
              wait (model.frame >= 4 * Block);
              foreach (mem.r_list[i])
                $display("[%0d] frame %0d: read outstanding at buffer %0d%s", cycle, model.frame,
                         mem.buffer_of(mem.r_list[i].addr), mem.r_list[i].held ? ", held" : "");
            end
          end
        join_none
      case (test)
        "desc_loss": lossy_traffic(frames);
        "stop_open": stop_open_test();
        "drop_stray": begin
          stray_traffic(frames);
          check_frame_count();
        end
        "stop_frame": begin
          mem.latency = 250;
          mem.jitter = 150;
          sink.ready_pct = 100;
          sink.stall_pct = 0;
          traffic(frames);
          stop_at_frame_start();
        end
        "stop_shed": begin
          bit [31:0] value;
          traffic(frames);
          reg_read(RegCntBase(5), value);
          sheds_before_stop = value;
          shed_summaries_at_stop = sb.shed_summaries;
          stop_and_watch();
        end
        "stop_held": begin
          traffic(frames);
          while (sb.job_summaries != model.released.size() && cycle < limit - drain_limit)
            @(posedge sif.clk);
          if (sb.job_summaries != model.released.size())
            fail($sformatf("%0d of %0d jobs summarized before STOP", sb.job_summaries, model.released.size()));
          sink.hold = 1;
          stop_and_watch();
        end
        "bresp_hold": bresp_hold_test();
        "carry_err_late": carry_err_late_test();
        "drop_stop", "drop_beams", "reopen", "commit_frame0": drop_run_traffic();
        "carry_hold": carry_hold_test();
        "drain_backlog": drain_backlog_test();
        "frame_edges", "frame_edges_six": edge_traffic();
        default: traffic(frames);
      endcase
    endtask

    // SPECTRA LOST INSIDE INGEST
    // Nothing at the ports shows a drop, since TREADY stays high. A bound probe counts the
    // spectra that ingest drops on arrival, and each is given to the spectrum in whose beats it
    // falls. The drop events of a run come only when the run is replayed, so they are counted
    // apart and checked against the model at the end.
    task lossy_traffic(int count);
      longint start = cycle;
      for (int f = 0; f < count; f++) begin
        longint t = model.frame + 1;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        if (f == lose_from) mem.hold_write = 1;
        if (f == lose_from + lose_frames) mem.hold_write = 0;
        for (int b = 0; b < beams; b++) begin
          byte unsigned data[Channels];
          int drops_at_start = drop_arrivals;
          int lost;
          gen.spectrum(b, t, data);
          mark_beat = 1;
          source.send(b, SpecBeats, data);
          repeat (f >= lose_from && f < lose_from + lose_frames + 8 ? LossWindow : DropWindow)
            @(posedge sif.clk);
          lost = drop_arrivals - drops_at_start;
          if (lost > 1) fail($sformatf("%0d drops on arrival within spectrum %0d of beam %0d", lost, t, b));
          model.spectrum(b, SpecBeats, data, lost != 0);
          if (lost != 0) begin
            spectra_lost++;
            if (first_lost_frame < 0) first_lost_frame = t;
            last_lost_frame = t;
          end
        end
      end
    endtask

    // STOP DRAIN
    // STOP and the first beat of frame 1,024 complete on the same edge. A CMD write that is
    // refused waits as long as STOP does, so a refused RUN gives the wait count that places
    // the beat.
    task stop_at_frame_start();
      byte unsigned data[Channels];
      bit err;
      int waits;
      repeat (2000 + 2 * frame_cycles) @(posedge sif.clk);
      reg_write(RegCmd, CmdRun);
      waits = apb.waits;
      gen.spectrum(0, model.frame + 1, data);
      if (model.apb_write(RegCmd, CmdStop)) fail("the model refuses STOP");
      fork
        apb.write(RegCmd, CmdStop, err);
        begin
          repeat (2 + waits) @(negedge sif.clk);
          mark_beat = 1;
          source.send(0, SpecBeats, data, 1);
        end
      join
      if (err) fail("STOP ended in PSLVERR");
      if (stop_at != marked_beat_at)
        fail($sformatf("STOP completed on edge %0d and the first beat of frame %0d on edge %0d", stop_at,
                       Block, marked_beat_at));
      $display("[%0d] STOP met the first beat of frame %0d (%0d wait states)", cycle, Block, waits);
      watch_drain();
    endtask

    task stop_and_watch();
      repeat (2000 + 2 * frame_cycles) @(posedge sif.clk);
      mem.hold_write = stop_write_hold > 0;
      reg_write(RegCmd, CmdStop);
      $display("[%0d] STOP with the output %s", cycle, sink.hold ? "held" : "ready");
      fork
        begin
          while (ctl_cycle < stop_at + stop_write_hold) @(posedge sif.clk);
          mem.hold_write = 0;
        end
        begin
          while (ctl_cycle < stop_at + stop_hold) @(posedge sif.clk);
          sink.hold = 0;
          released_at = ctl_cycle;
          // A hold after each group leaves the engine quiet between groups, where a SHED
          // summary may be all that waits.
          while (group_hold > 0 && ended_at < 0) begin
            longint seen = last_group_at;
            @(posedge sif.clk);
            if (last_group_at != seen) begin
              sink.hold = 1;
              repeat (group_hold) @(posedge sif.clk);
              sink.hold = 0;
              group_holds++;
            end
          end
        end
      join_none
      watch_drain();
    endtask

    // Polls STATUS and IRQ_STATUS in turn from STOP to the end of the drain.
    task watch_drain();
      bit [31:0] value;
      longint not_drained_at = -1;
      bit stopping_seen = 0;
      while (ended_at < 0 && ctl_cycle < stop_at + drain_limit + stop_hold) begin
        reg_read(RegStatus, value);
        if (value[3]) stopping_seen = 1;
        if (value[3] && !value[0]) fail($sformatf("STATUS %h: STOPPING without RUNNING", value));
        if (!value[4]) not_drained_at = ctl_cycle;
        else if (drained_at < 0) drained_at = ctl_cycle;
        if (!value[3]) begin
          ended_at = ctl_cycle;
          if (value[0] || !value[4]) fail($sformatf("STATUS %h at the end of STOPPING", value));
        end
        reg_read(RegIrqStatus, value);
        if (value[`IZS_IRQ_STOPPED] && stopped_at < 0) stopped_at = ctl_cycle;
      end
      if (ended_at < 0) begin
        fail($sformatf("STOPPING still set %0d cycles after STOP", ctl_cycle - stop_at));
        return;
      end
      if (stopped_at < 0) begin
        reg_read(RegIrqStatus, value);
        if (value[`IZS_IRQ_STOPPED]) stopped_at = ctl_cycle;
        else fail("STOPPED not raised at the end of the drain");
      end
      // late records would still reach the sink
      repeat (20000) @(posedge sif.clk);
      $display("[%0d] STOP on edge %0d, output released %0d, DRAINED seen %0d, STOPPED seen %0d, STOPPING clear %0d, last record %0d",
               cycle, stop_at, released_at, drained_at, stopped_at, ended_at, last_record_at);
      if (!stopping_seen) fail("STOPPING never read as set after STOP");
      if (last_record_at > drained_at + DrainSlack)
        fail($sformatf("a record left %0d cycles after STATUS.DRAINED read as set",
                       last_record_at - drained_at));
      if (last_record_at > stopped_at + DrainSlack)
        fail($sformatf("a record left %0d cycles after IRQ_STATUS.STOPPED read as set",
                       last_record_at - stopped_at));
      if (stopped_at < not_drained_at)
        fail($sformatf("STOPPED read as set on edge %0d, DRAINED read as clear on edge %0d", stopped_at,
                       not_drained_at));
      if (test == "stop_frame") begin
        $display("  STOPPING lasted %0d cycles, bound %0d", ended_at - stop_at, StopBound);
        if (ended_at - stop_at > StopBound) fail("STOPPING outlasted 1.5 native block periods");
      end
    endtask

    // Conditions each test must reach.
    function void control_checks();
      case (test)
        "desc_loss": begin
          $display("  spectra dropped %0d of %0d sent in frames %0d to %0d, drop events %0d to %0d cycles after the first beat",
                   spectra_lost, model.cnt_spectra, first_lost_frame, last_lost_frame, drop_offset_min,
                   drop_offset_max);
          if (drops_outside > 0)
            fail($sformatf("%0d drop events came while no spectrum waited for one", drops_outside));
          if (spectra_lost <= 2 * max_beams)
            fail($sformatf("%0d spectra dropped, the descriptor queue of %0d was never overrun", spectra_lost,
                           2 * max_beams));
          if (drop_events != model.cnt_dropped)
            fail($sformatf("%0d drop events, model %0d", drop_events, model.cnt_dropped));
        end
        "stop_shed": begin
          $display("  %0d jobs shed before STOP, %0d SHED summaries after it, %0d holds after a group",
                   sheds_before_stop, sb.shed_summaries - shed_summaries_at_stop, group_holds);
          if (sheds_before_stop == 0) fail("no job was shed before STOP");
          if (sb.shed_summaries == shed_summaries_at_stop) fail("no SHED summary waited at STOP");
        end
        "stop_open": stop_open_checks();
        "drop_stray": drop_stray_checks();
        "kill_half": begin
          $display("  buffer writes meeting outstanding reads of the same buffer %0d, reads held for a write %0d, SHED summaries %0d",
                   mem.buffer_meetings, mem.held_reads, sb.shed_summaries);
          if (mem.buffer_meetings == 0) fail("no buffer was written while reads of it were outstanding");
          if (sb.shed_summaries == 0) fail("no job was shed");
        end
        "bresp_hold": bresp_hold_checks();
        "carry_err_late": carry_err_late_checks();
        "drop_stop", "drop_beams", "reopen", "commit_frame0": drop_run_checks();
        "carry_hold": carry_hold_checks();
        "drain_backlog": drain_backlog_checks();
        "frame_edges", "frame_edges_six": edge_checks();
        default: ;
      endcase
    endfunction

    // STOP IN THE FIRST FRAME OF A BLOCK
    // A read of job 1's tile 10 is held in memory, so job 1 still holds slot 0 as its overlap
    // when block 4 opens there. Job 0 cannot be used, because the OPEN of block 3 reopens its
    // own overlap slot and sheds it. STOP follows the first beat of frame 4,096 by about 100
    // cycles, while that spectrum is still in tree1, so the writer's OPEN of block 4 comes after
    // STOP. That OPEN sheds job 1, and the fetcher's kill mask must follow it within two cycles.
    // The back end's kill notice waits until the fetcher takes the tile command on offer, which
    // is only after the held read returns, and no read of slot 0 may leave before the notice.
    localparam int OpenStopDelay = 100;  // edges from the first beat of frame 4,096 to STOP
    localparam int OpenStopWindow = 200;
    localparam int OpenRelease = 50_000;  // cycles the read stays held after STOP
    localparam int HardShedBound = 2;  // edges from a taken OPEN to the fetcher's kill mask
    localparam int OpenJob = 1;

    int open_hold = -1;
    longint open_hold_frame = -1;
    longint open_hold_edge = -1;
    bit [31:0] open_frame_lo = 0;
    longint slot0_read_at[$];  // edges of reads of beam 0 pass 0 slot 0 from frame 4,096 on

    task watch_slot0_reads();
      bit [39:0] lo = model.mem_base;
      forever begin
        @(posedge sif.clk);
        if (aif.arvalid === 1 && aif.arready === 1 && aif.araddr >= lo && aif.araddr < lo + (40'd1 << 21))
          slot0_read_at.push_back(izs_tb_watch_pkg::now + 1);
      end
    endtask

    task stop_open_test();
      byte unsigned data[Channels];
      open_hold = add_hold(OpenJob, 10);
      fork
        hold_reads();
        begin
          while (!hold_taken[open_hold]) @(posedge sif.clk);
          open_hold_frame = model.frame;
          open_hold_edge = izs_tb_watch_pkg::now;
        end
      join_none
      traffic(frames);

      // frame 4,096 after a quiet input
      repeat (2000 + 2 * frame_cycles) @(posedge sif.clk);
      fork
        watch_slot0_reads();
      join_none
      gen.spectrum(0, model.frame + 1, data);
      model.spectrum(0, SpecBeats, data);
      fork
        begin
          mark_beat = 1;
          source.send(0, SpecBeats, data);
        end
        begin
          wait (marked_beat_at >= 0);
          // the APB setup and access phases take the last edges
          while (ctl_cycle < marked_beat_at + OpenStopDelay - 3) @(posedge sif.clk);
          reg_write(RegCmd, CmdStop);
        end
      join
      reg_read(16'h0030, open_frame_lo);
      $display("[%0d] STOP %0d edges after the first beat of frame %0d, FRAME_LO %0d", cycle,
               stop_at - marked_beat_at, 4 * Block, open_frame_lo);

      fork
        begin
          repeat (OpenRelease) @(posedge sif.clk);
          release_hold(open_hold, mem.cycle + 200);
        end
      join_none
      watch_drain();
    endtask

    function longint first_stop_edge();
      longint edges[$] = izs_tb_watch_pkg::cmd_at;
      int values[$] = izs_tb_watch_pkg::cmd_value;
      bit refused[$] = izs_tb_watch_pkg::cmd_err;
      foreach (edges[i]) if (values[i] == CmdStop && !refused[i]) return edges[i];
      return -1;
    endfunction

    function void stop_open_checks();
      longint stop_edge = first_stop_edge();
      longint opens[$] = izs_tb_watch_pkg::open_at;
      longint kills[$] = izs_tb_watch_pkg::kill_at;
      longint hard_kills[$] = izs_tb_watch_pkg::hard_kill_at;
      longint hard_kills_after[$];
      longint last_open = opens.size() > 0 ? opens[$] : -1;
      int kills_before = 0;
      int kills_after = 0;
      izs_job job = model.find_job(0, 0, OpenJob);
      string fate = "not released";
      string firsts = "";
      foreach (kills[i])
        if (kills[i] < stop_edge) kills_before++;
        else kills_after++;
      if (job != null) fate = sb.own_summary.exists(job.name()) ? "searched" : "shed";
      $display("  read of tile 10 held from frame %0d (edge %0d), STOP on edge %0d, last OPEN on edge %0d",
               open_hold_frame, open_hold_edge, stop_edge, last_open);
      if (sb.shed_first.exists(0)) foreach (sb.shed_first[0][n]) firsts = {firsts, $sformatf(" %0d", sb.shed_first[0][n])};
      $display("  kills %0d before STOP and %0d after it (last on edge %0d), job %0d %s", kills_before, kills_after,
               kills.size() > 0 ? kills[$] : -1, OpenJob, fate);
      $display("  SHED summaries %0d counting %0d blocks, first blocks:%s", sb.shed_summaries, sb.shed_total, firsts);
      // HARD SHED AT THE FETCHER
      // Every read of tile 10 was issued long before the OPEN, and no other job can start while
      // job 1's command is on offer, so any read of slot 0 up to the notice would be job 1's.
      foreach (hard_kills[i]) if (hard_kills[i] > stop_edge) hard_kills_after.push_back(hard_kills[i]);
      if (hard_kills_after.size() != 1)
        fail($sformatf("%0d hard sheds reached the fetcher after STOP, one expected", hard_kills_after.size()));
      else if (hard_kills_after[0] <= last_open || hard_kills_after[0] > last_open + HardShedBound)
        fail($sformatf("the fetcher's kill mask came %0d edges after the OPEN of block 4, bound %0d",
                       hard_kills_after[0] - last_open, HardShedBound));
      if (kills_after != 1) fail($sformatf("%0d kill notices after STOP, one expected", kills_after));
      else begin
        longint fills[$] = izs_tb_watch_pkg::fill_at;
        int reads_between = 0;
        int fills_between = 0;
        foreach (slot0_read_at[i]) if (slot0_read_at[i] > last_open && slot0_read_at[i] <= kills[$]) reads_between++;
        foreach (fills[i]) if (fills[i] > last_open && fills[i] <= kills[$]) fills_between++;
        $display("  kill mask %0d edges and kill notice %0d edges after the OPEN of block 4, with %0d reads of slot 0 and %0d tile fills between",
                 hard_kills_after.size() > 0 ? hard_kills_after[0] - last_open : -1, kills[$] - last_open,
                 reads_between, fills_between);
        if (reads_between > 0)
          fail($sformatf("%0d reads of slot 0 between the OPEN of block 4 and the kill notice", reads_between));
      end
      if (fate != "shed") fail($sformatf("job %0d %s, the OPEN of block 4 must shed it", OpenJob, fate));
      if (open_hold_frame < 0) fail($sformatf("the read of job %0d's tile 10 was never held", OpenJob));
      if (stop_edge < 0) fail("no STOP accepted");
      if (marked_beat_at < 0 || stop_at - marked_beat_at < 0 || stop_at - marked_beat_at >= OpenStopWindow)
        fail($sformatf("STOP %0d edges after the first beat of frame %0d", stop_at - marked_beat_at, 4 * Block));
      if (open_frame_lo != 4 * Block + 1)
        fail($sformatf("FRAME_LO %0d after STOP, frame %0d not begun before it", open_frame_lo, 4 * Block));
      if (last_open <= stop_edge) fail("the OPEN of block 4 came before STOP");
      if (kills_before > 0 || hard_kills.size() > hard_kills_after.size())
        fail($sformatf("%0d kills before STOP, job %0d was not running at the OPEN of block 4", kills_before,
                       OpenJob));
    endfunction

    // STRAY BEAM INSIDE A RUN OF DROPPED SLOTS
    // As in the lost-spectrum test, but at BEAMS below MAX_BEAMS. After the first dropped
    // spectrum that leaves beams of its frame to come, one spectrum of a beam at or above BEAMS
    // is sent, then the rest of the frame. Such a beam takes no part in framing and is counted
    // as a bad beam, so the model is given it as a bad spectrum whatever ingest did with it.
    int stray_beam = -1;
    longint stray_frame = -1;
    int stray_after = -1;  // beam sent just before the stray spectrum
    int stray_arrival_drops = -1;
    int frames_sent = 0;
    bit [31:0] stray_frame_lo = 0;

    task stray_traffic(int count);
      longint start = cycle;
      stray_beam = max_beams - 2;
      if (stray_beam < beams) fail($sformatf("no beam between BEAMS %0d and MAX_BEAMS %0d", beams, max_beams));
      for (int f = 0; f < count; f++) begin
        longint t = model.frame + 1;
        bit lossy = f >= lose_from && f < lose_from + lose_frames + 8;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        if (f == lose_from) mem.hold_write = 1;
        if (f == lose_from + lose_frames) mem.hold_write = 0;
        for (int b = 0; b < beams; b++) begin
          byte unsigned data[Channels];
          int drops_at_start = drop_arrivals;
          int lost;
          gen.spectrum(b, t, data);
          mark_beat = 1;
          source.send(b, SpecBeats, data);
          repeat (lossy ? LossWindow : DropWindow) @(posedge sif.clk);
          lost = drop_arrivals - drops_at_start;
          if (lost > 1) fail($sformatf("%0d drops on arrival within spectrum %0d of beam %0d", lost, t, b));
          model.spectrum(b, SpecBeats, data, lost != 0);
          if (lost != 0) begin
            spectra_lost++;
            if (first_lost_frame < 0) first_lost_frame = t;
            last_lost_frame = t;
          end
          if (lost != 0 && stray_frame < 0 && b < beams - 1) begin
            byte unsigned stray[Channels];
            drops_at_start = drop_arrivals;
            gen.spectrum(stray_beam, t, stray);
            mark_beat = 1;
            source.send(stray_beam, SpecBeats, stray);
            repeat (LossWindow) @(posedge sif.clk);
            stray_arrival_drops = drop_arrivals - drops_at_start;
            model.spectrum(stray_beam, SpecBeats, stray, stray_arrival_drops != 0);
            stray_frame = t;
            stray_after = b;
            $display("[%0d] stray beam %0d sent in frame %0d after dropped beam %0d, %0d drops on arrival",
                     cycle, stray_beam, t, b, stray_arrival_drops);
          end
        end
        frames_sent++;
      end
    endtask

    // FRAME_LO once ingest has emptied its FIFO, against the frames sent.
    task check_frame_count();
      repeat (2000 + 2 * frame_cycles) @(posedge sif.clk);
      reg_read(16'h0030, stray_frame_lo);
      $display("[%0d] FRAME_LO %0d after %0d frames sent", cycle, stray_frame_lo, frames_sent);
      if (stray_frame_lo != frames_sent)
        fail($sformatf("FRAME_LO %0d, frames sent %0d", stray_frame_lo, frames_sent));
    endtask

    function void drop_stray_checks();
      int after_run = 0;
      $display("  spectra dropped %0d in frames %0d to %0d, stray beam %0d in frame %0d after beam %0d",
               spectra_lost, first_lost_frame, last_lost_frame, stray_beam, stray_frame, stray_after);
      if (stray_frame < 0) fail("no stray spectrum was sent inside a run");
      if (model.frames_begun != frames_sent)
        fail($sformatf("model began %0d frames, %0d sent", model.frames_begun, frames_sent));
      // record groups summarized after the run with samples past it
      foreach (model.released[i]) begin
        izs_job j = model.released[i];
        if (sb.own_summary.exists(j.name()) && model.sample_of(j) + Block > last_lost_frame) after_run++;
      end
      $display("  %0d job summaries of blocks ending after the run checked against the model", after_run);
      if (after_run == 0) fail("no job of a block ending after the run was checked");
    endfunction

    // WRITE RESPONSES HELD ACROSS A REOPEN
    // The writer issues no burst while 32 write responses are outstanding, so it cannot
    // write blocks 2 and 3 behind a held response. Pass 0 is therefore disabled from frame
    // 2,048 to 4,095, and blocks 2 and 3 are never written. The response of block 1's last
    // burst is held, every later one waits behind it since writes use one ID, and block 4
    // opens in slot 0, the overlap buffer of job 1, with that response still held. The
    // writer soon stalls on block 4's bursts, so ingest drops spectra, which the model is
    // told on arrival. The hold ends 100 frames after frame 4,096.
    localparam int BrespReleaseFrames = 100;
    izs_tb_burst bresp_held;
    longint bresp_held_at = -1;
    longint bresp_released_at = -1;
    int bresp_opens = 0;  // opens seen at the release
    int bresp_queued = 0;  // write responses waiting at the release
    int bresp_slot0 = 0;  // of them, bursts into slot 0
    int bresp_lost = 0;
    bit [31:0] bresp_frame_lo = 0;

    // Holds the newest burst into slot 1 from frame 2,048 on and lets the one held before it
    // go, so that at the end only the response of block 1's last burst is held.
    task hold_bresp();
      bit [39:0] slot1 = model.mem_base + (40'd1 << 21);
      while (bresp_released_at < 0) begin
        @(negedge sif.clk);
        if (model.frame < 2 * Block) continue;
        foreach (mem.b_q[i]) begin
          izs_tb_burst b = mem.b_q[i];
          if (b == bresp_held || b.addr < slot1 || b.addr >= slot1 + (40'd1 << 21) ||
              b.ready_at > longint'(1) << 60)
            continue;
          if (model.frame >= 3 * Block) fail($sformatf("write into slot 1 at %h during block 3", b.addr));
          b.ready_at = longint'(1) << 61;
          if (bresp_held != null) bresp_held.ready_at = mem.cycle;
          bresp_held = b;
          bresp_held_at = mem.cycle;
        end
      end
    endtask

    task release_bresp();
      bit [39:0] slot0 = model.mem_base;
      if (bresp_held == null) begin
        fail("no write response of block 1 was held");
        return;
      end
      foreach (mem.b_q[i]) begin
        bresp_queued++;
        if (mem.b_q[i].addr >= slot0 && mem.b_q[i].addr < slot0 + (40'd1 << 21)) bresp_slot0++;
      end
      bresp_opens = izs_tb_watch_pkg::open_at.size();
      bresp_held.ready_at = mem.cycle + 2;
      bresp_released_at = mem.cycle;
      $display("[%0d] frame %0d: response of %h released after %0d memory cycles, %0d waiting, %0d of them into slot 0, %0d opens seen",
               cycle, model.frame, bresp_held.addr, bresp_released_at - bresp_held_at, bresp_queued,
               bresp_slot0, bresp_opens);
    endtask

    task bresp_hold_test();
      longint start = cycle;
      izs_tb_watch_pkg::trace = verbose;
      fork
        hold_bresp();
      join_none
      for (int f = 0; f < frames; f++) begin
        byte unsigned data[Channels];
        int drops_at_start;
        int lost;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        if (f == Block + 500 || f == 3 * Block + 500) begin
          reg_write(RegPassEn, f < 2 * Block ? 6'b000000 : 6'b000001);
          reg_write(RegCmd, CmdCommit);
        end
        if (f == 4 * Block + BrespReleaseFrames) release_bresp();
        gen.spectrum(0, model.frame + 1, data);
        drops_at_start = drop_arrivals;
        source.send(0, SpecBeats, data);
        repeat (DropWindow) @(posedge sif.clk);
        lost = drop_arrivals - drops_at_start;
        if (lost > 1) fail($sformatf("%0d drops on arrival within one spectrum", lost));
        if (lost != 0) bresp_lost++;
        model.spectrum(0, SpecBeats, data, lost != 0);
      end

      // With one beam every spectrum begins a frame, a dropped one through its slot in the run.
      // Ingest works the run off after the release, and STOP would discard what is left of it.
      for (int n = 0; n < 200 && bresp_frame_lo != frames; n++) begin
        repeat (1000) @(posedge sif.clk);
        reg_read(16'h0030, bresp_frame_lo);
      end
    endtask

    function void bresp_hold_checks();
      izs_job job = model.find_job(0, 0, 1);
      $display("  response of block 1's last burst held %0d cycles, %0d responses waiting at the release (%0d into slot 0), %0d opens seen, %0d spectra dropped, SHED summaries %0d",
               bresp_released_at - bresp_held_at, bresp_queued, bresp_slot0, bresp_opens, bresp_lost,
               sb.shed_summaries);
      if (job == null) fail("the model has no job of block 1");
      else
        $display("  block 1 %s", sb.own_summary.exists(job.name()) ? "searched with its own summary" :
                 "without a summary of its own");
      if (model.find_job(0, 0, 2) != null || model.find_job(0, 0, 3) != null)
        fail("blocks 2 or 3 were released with pass 0 disabled");
      // opens of blocks 0, 1 and 4
      if (bresp_opens < 3) fail("block 4 had not opened when the response was released");
      if (bresp_slot0 == 0) fail("no write into slot 0 waited for its response at the release");
      $display("  FRAME_LO %0d before STOP, %0d frames sent", bresp_frame_lo, frames);
      if (bresp_frame_lo != frames) fail($sformatf("FRAME_LO %0d, %0d frames sent", bresp_frame_lo, frames));
    endfunction

    // CARRY WRITE ERROR AFTER THE NEXT JOB STARTED
    // The last burst of job 3's last tile is held in memory until job 4 is queued. Once it is
    // let go, job 3 computes its last tile, and its carry write of trial 1,020 in the last
    // round ends in SLVERR. Job 4 issues its first reads at about the same time, so the error
    // response is held until 400 cycles after job 4's first tile read (trial region 0 of either
    // of its buffers), for at most 2,000 cycles, which stays below the writer's 32 outstanding
    // bursts. A failed carry write makes the next job of the stream start cold, so the model
    // runs job 4 cold. Job 4's carry reads of trials 0 to 991 must also wait for the responses
    // of job 3's last carry writes, which the port tally of the carry_hold test checks.
    localparam int CarryErrJob = 3;
    localparam int CarryErrTrial = 1020;
    localparam int CarryErrAfterStart = 400;
    localparam int CarryErrMaxHold = 2000;
    izs_tb_err_rule carry_err_rule;
    longint carry_err_released_at = -1;  // memory cycles
    longint carry_err_next_read_at = -1;  // first tile read of the next job
    longint carry_err_next_carry_at = -1;
    int carry_err_next_carry_reads = 0;  // carry reads of tile 0 before the error response
    longint carry_err_at = -1;  // the failed write's address accepted
    longint carry_err_resp_at = -1;  // its error response taken

    task carry_err_release(int hold);
      izs_job next = model.find_job(0, 0, CarryErrJob + 1);
      bit [39:0] carry = model.mem_base + 40'(max_beams) * (40'd1 << 25);
      if (!hold_taken[hold]) fail($sformatf("the last burst of job %0d's last tile was never read", CarryErrJob));
      if (next == null) fail($sformatf("job %0d is not released at the release of the read", CarryErrJob + 1));
      else next.cold_start = 1;
      carry_err_rule = new();
      carry_err_rule.is_read = 0;
      carry_err_rule.lo = carry + 40'(CarryErrTrial << 8);
      carry_err_rule.hi = carry_err_rule.lo + 255;
      mem.rules.push_back(carry_err_rule);
      carry_err_released_at = mem.cycle + 200;
      release_hold(hold, carry_err_released_at);
      fork
        watch_carry_err();
      join_none
    endtask

    task watch_carry_err_resp();
      while (carry_err_resp_at < 0) begin
        @(posedge sif.clk);
        if (aif.bvalid === 1 && aif.bready === 1 && aif.bresp[1] === 1) begin
          carry_err_resp_at = mem.cycle;
          $display("[%0d] error response of the carry write of trial %0d taken on memory cycle %0d", cycle,
                   CarryErrTrial, mem.cycle);
        end
      end
    endtask

    // Stamps the next job's first reads and the failed write in memory cycles, and holds the
    // error response until the next job has started.
    task watch_carry_err();
      bit [39:0] carry = model.mem_base + 40'(max_beams) * (40'd1 << 25);
      bit [39:0] own = model.mem_base + 40'((CarryErrJob + 1) % 4) * (40'd1 << 21);
      bit [39:0] overlap = model.mem_base + 40'(CarryErrJob % 4) * (40'd1 << 21);
      izs_tb_burst seen[$];
      izs_tb_burst failed;
      fork
        watch_carry_err_resp();
      join_none
      while (mem.cycle < carry_err_released_at + 400_000) begin
        @(negedge sif.clk);
        if (carry_err_at < 0 && carry_err_rule.hits > 0) begin
          carry_err_at = mem.cycle;
          $display("[%0d] carry write of trial %0d accepted on memory cycle %0d, to be answered with SLVERR", cycle,
                   CarryErrTrial, mem.cycle);
        end
        if (failed == null)
          foreach (mem.b_q[i])
            if (mem.b_q[i].resp != 0 && mem.b_q[i].addr == carry_err_rule.lo) failed = mem.b_q[i];
        if (failed != null && carry_err_resp_at < 0) begin
          longint start = carry_err_next_read_at;
          if ((start >= 0 && mem.cycle >= start + CarryErrAfterStart) || mem.cycle >= carry_err_at + CarryErrMaxHold)
            failed.ready_at = mem.cycle;
          else failed.ready_at = longint'(1) << 61;
        end
        if (mem.cycle < carry_err_released_at) continue;
        foreach (mem.r_list[i]) begin
          izs_tb_burst b = mem.r_list[i];
          if (b.beat != 0 || seen.find_first_index(x) with (x == b) .size() != 0) continue;
          seen.push_back(b);
          if (seen.size() > 64) void'(seen.pop_front());
          if (((b.addr >= own && b.addr < own + (40'd1 << 16)) ||
               (b.addr >= overlap && b.addr < overlap + (40'd1 << 16))) && carry_err_next_read_at < 0) begin
            carry_err_next_read_at = mem.cycle;
            $display("[%0d] job %0d issues its first tile read, at %h on memory cycle %0d", cycle, CarryErrJob + 1,
                     b.addr, mem.cycle);
          end
          if (b.addr >= carry && b.addr < carry + 40'(32 << 8)) begin
            if (carry_err_next_carry_at < 0) begin
              carry_err_next_carry_at = mem.cycle;
              $display("[%0d] job %0d issues its first carry read, trial %0d on memory cycle %0d", cycle,
                       CarryErrJob + 1, (b.addr - carry) >> 8, mem.cycle);
            end
            if (carry_err_resp_at < 0) carry_err_next_carry_reads++;
          end
        end
        if (carry_err_resp_at >= 0 && carry_err_next_read_at >= 0) break;
      end
    endtask

    task carry_err_late_test();
      int hold = add_hold(CarryErrJob % 4, 31);
      izs_tb_watch_pkg::trace = verbose;
      fork
        hold_reads();
        carry_hold_ports();
      join_none
      for (longint f = 0; f < frames; f++) begin
        if (f == (CarryErrJob + 2) * Block + 20) carry_err_release(hold);
        quiet_frame(f, frame_cycles);
      end
    endtask

    function void carry_err_late_checks();
      izs_job next = model.find_job(0, 0, CarryErrJob + 1);
      $display("  read released on memory cycle %0d, job %0d first read a tile on %0d and a carry record of tile 0 on %0d (%0d carry reads before the error response), failed carry write accepted on %0d and answered on %0d",
               carry_err_released_at, CarryErrJob + 1, carry_err_next_read_at, carry_err_next_carry_at,
               carry_err_next_carry_reads, carry_err_at, carry_err_resp_at);
      if (next != null && next.records.size() > 0)
        $display("  model summary of job %0d: %s", CarryErrJob + 1, next.records[next.records.size()-1].show());
      if (carry_err_rule == null || carry_err_rule.hits != 1)
        fail($sformatf("the carry write of trial %0d was not answered with exactly one error", CarryErrTrial));
      if (carry_err_next_read_at < 0) fail($sformatf("job %0d never read a tile", CarryErrJob + 1));
      if (carry_err_resp_at < 0) fail("the error response was never taken");
      else if (carry_err_next_read_at < 0 || carry_err_resp_at <= carry_err_next_read_at)
        fail($sformatf("the error response came before job %0d issued a tile read", CarryErrJob + 1));
      if (stream_bad > 0)
        fail($sformatf("%0d carry reads while a last-tile carry write of the job before awaited its B", stream_bad));
      if (carry_err_at >= 0 && carry_err_at > carry_err_released_at + 100_000)
        fail("the failed carry write came more than 100,000 cycles after the release, not in job 3's last round");
      if (next == null || !next.evaluated) fail($sformatf("job %0d was not reported", CarryErrJob + 1));
    endfunction

    // RUNS OF DROPPED SLOTS, REOPENED BLOCKS AND A COMMIT BEFORE FRAME 0
    int run_sent = 0;  // spectra sent from the start of the write hold
    int run_lost = 0;  // of them, dropped on arrival
    int run_frame_lo = -1;  // FRAME_LO after STOP
    int run_processed = -1;  // spectra of the hold that ingest had begun at STOP
    int run_discarded_lost = 0;  // dropped spectra discarded by STOP
    bit run_last_lost = 0;  // the last spectrum before STOP was dropped
    bit [31:0] commit_status = 0;  // STATUS after the COMMIT written before frame 0
    int commit_beams = 0;

    function bit drop_run_test();
      return test inside {"drop_stop", "drop_beams", "reopen", "commit_frame0"};
    endfunction

    function void configure_drop_run();
      case (test)
        // one beam, so that every spectrum begins a frame and FRAME_LO counts those ingest began
        "drop_stop": begin
          beams = 1;
          pass_en = 6'b000001;
          frames = 700;
          lose_from = 600;
          lose_frames = 80;
        end
        // half of MAX_BEAMS, every beam sent in order
        "drop_beams": begin
          beams = max_beams / 2;
          frames = 1300;
          lose_from = 600;
          lose_frames = 30;
        end
        // beam 1 leaves at frame 1,024 and returns at 2,048, inside its block 0 of passes 2 and 3
        "reopen": begin
          beams = 2;
          pass_en = 6'b001100;
          frames = 3300;
        end
        // BEAMS, PASS_EN, SNR_THR and beam 0's mask committed after RUN, before any spectrum
        "commit_frame0": begin
          if (beams < 2) beams = 2;
          if (beams >= max_beams) beams = max_beams - 1;
          pass_en = 6'b000001;
          frames = 1300;
          frame_cycles = 400 + 260 * (beams + 1) * 2;
        end
        default: ;
      endcase
    endfunction

    task drop_run_traffic();
      case (test)
        "drop_stop": drop_stop_traffic();
        "drop_beams": lossy_traffic(frames);
        "reopen": reopen_traffic();
        "commit_frame0": commit_frame0_traffic();
        default: ;
      endcase
    endtask

    // STOP is written while the write channel is held and every spectrum is dropped into the
    // run. The spectra of the hold are kept from the model until FRAME_LO, read after STOP,
    // tells how many ingest began. The model takes those and discards the rest.
    task drop_stop_traffic();
      longint start = cycle;
      int beam_q[$];
      bit lost_q[$];
      byte unsigned data_q[$][Channels];
      bit err;
      bit [31:0] value;
      longint begun;
      for (int f = 0; f < lose_from + lose_frames; f++) begin
        byte unsigned data[Channels];
        int drops_at_start = drop_arrivals;
        int lost;
        bit held = f >= lose_from;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        if (f == lose_from) begin
          mem.hold_write = 1;
          begun = model.frames_begun;
        end
        gen.spectrum(0, f, data);
        mark_beat = 1;
        source.send(0, SpecBeats, data);
        repeat (held ? LossWindow : DropWindow) @(posedge sif.clk);
        lost = drop_arrivals - drops_at_start;
        if (lost > 1) fail($sformatf("%0d drops on arrival within spectrum %0d", lost, f));
        if (!held) model.spectrum(0, SpecBeats, data, lost != 0);
        else begin
          beam_q.push_back(0);
          lost_q.push_back(lost != 0);
          data_q.push_back(data);
          run_sent++;
          if (lost != 0) run_lost++;
        end
        run_last_lost = lost != 0;
      end
      apb.write(RegCmd, CmdStop, err);
      if (err) fail("STOP ended in PSLVERR");
      $display("[%0d] STOP with the write channel held, %0d of %0d spectra of the hold dropped, the last %s",
               cycle, run_lost, run_sent, run_last_lost ? "dropped" : "stored");
      reg_read(16'h0030, value);
      run_frame_lo = value;
      run_processed = int'(longint'(value) - begun);
      if (run_processed < 0 || run_processed > run_sent) begin
        fail($sformatf("FRAME_LO %0d after STOP, %0d frames before the hold and %0d sent in it", value,
                       begun, run_sent));
        run_processed = run_processed < 0 ? 0 : run_sent;
      end
      foreach (beam_q[i])
        if (i < run_processed) model.spectrum(beam_q[i], SpecBeats, data_q[i], lost_q[i]);
        else begin
          model.discard(beam_q[i], SpecBeats, lost_q[i]);
          if (lost_q[i]) run_discarded_lost++;
        end
      if (model.apb_write(RegCmd, CmdStop)) fail("the model refuses STOP");
      repeat (2000) @(posedge sif.clk);
      mem.hold_write = 0;
    endtask

    // BEAMS falls to 1 at the boundary of frame 1,024 and returns to 2 at frame 2,048.
    task reopen_traffic();
      longint start = cycle;
      for (int f = 0; f < frames; f++) begin
        longint t = model.frame + 1;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        for (int b = 0; b < (b == 0 ? beams : model.active.beams); b++) spectrum(b, t);
        if (f == Block - 200 || f == 2 * Block - 200) begin
          reg_write(RegBeams, f < Block ? 1 : 2);
          reg_write(RegCmd, CmdCommit);
        end
      end
    endtask

    task commit_frame0_traffic();
      bit [31:0] value;
      repeat (200) @(posedge sif.clk);
      commit_beams = beams + 1;
      for (int w = 0; w < 24; w++) begin
        gen.mask[0][w] = gen.mask[0][w] | ($urandom & $urandom & $urandom);
        reg_write(RegMask + 16'(4 * w), gen.mask[0][w]);
      end
      reg_write(RegBeams, commit_beams);
      reg_write(RegPassEn, 6'b000011);
      reg_write(RegSnrThr, snr_thr + 16'h0080);
      reg_write(RegCmd, CmdCommit);
      reg_read(RegStatus, commit_status);
      if (!commit_status[1]) fail($sformatf("STATUS %h: no COMMIT_PENDING after a COMMIT while RUNNING", commit_status));
      reg_read(RegIrqStatus, value);
      if (value[`IZS_IRQ_COMMIT_DONE]) begin
        bit err;
        apb.write(RegIrqStatus, 32'h1 << `IZS_IRQ_COMMIT_DONE, err);
      end
      if (!model.commit_pending) fail("the model holds no pending COMMIT before frame 0");
      beams = commit_beams;
      pass_en = 6'b000011;
      traffic(frames);
      reg_read(RegStatus, value);
      if (value[1]) fail($sformatf("STATUS %h: COMMIT_PENDING after %0d frames", value, frames));
    endtask

    function void drop_run_checks();
      $display("  model: %0d dropped, %0d bad beams, %0d missing, %0d beams passed by runs, %0d drops without a place in a run, %0d frames",
               model.cnt_dropped, model.cnt_bad_beam, model.cnt_missing, model.run_walked, model.run_no_place,
               model.frames_begun);
      case (test)
        "drop_stop": begin
          $display("  FRAME_LO %0d after STOP, %0d of %0d spectra of the hold begun, %0d dropped spectra discarded",
                   run_frame_lo, run_processed, run_sent, run_discarded_lost);
          if (run_lost <= 2 * max_beams)
            fail($sformatf("%0d spectra dropped in the hold, the order of %0d was never overrun", run_lost,
                           2 * max_beams));
          if (!run_last_lost) fail("the last spectrum before STOP was not dropped, so no run waited");
          if (run_discarded_lost == 0) fail("STOP discarded no dropped spectrum");
        end
        "drop_beams": begin
          $display("  spectra dropped %0d of %0d sent in frames %0d to %0d", spectra_lost, model.cnt_spectra,
                   first_lost_frame, last_lost_frame);
          if (spectra_lost <= 2 * max_beams)
            fail($sformatf("%0d spectra dropped, the order of %0d was never overrun", spectra_lost, 2 * max_beams));
          if (beams >= max_beams) fail("BEAMS is not below MAX_BEAMS");
          if (model.cnt_bad_beam != 0 || model.cnt_missing != 0)
            fail("the stimulus sent a bad or missing beam, so FRAMING says nothing of the run");
        end
        "reopen": begin
          izs_job job;
          for (int p = 2; p < Passes; p++) begin
            int count = 0;
            if (!pass_en[p]) continue;
            foreach (model.streams[1][p].jobs[i]) if (model.streams[1][p].jobs[i].m == 0) count++;
            job = model.find_job(1, p, 0);
            if (job == null || !job.evaluated) fail($sformatf("beam 1 pass %0d block 0 was not reported", p));
            else if (!job.partial || job.vend >= 2047)
              fail($sformatf("beam 1 pass %0d block 0 was not closed by the removal", p));
            if (count != 1) fail($sformatf("the model has %0d jobs of beam 1 pass %0d block 0", count, p));
          end
          job = model.find_job(1, 2, 1);
          if (job == null || !job.evaluated) fail("beam 1 pass 2 block 1, where the return begins, was not reported");
          else if (job.vstart != Block) fail($sformatf("beam 1 pass 2 block 1 starts at tile position %0d", job.vstart));
        end
        "commit_frame0": begin
          izs_job job = model.find_job(commit_beams - 1, 1, 0);
          if (job == null || !job.evaluated) fail("no pass-1 job of the beam added at frame 0 was reported");
          job = model.find_job(0, 0, 0);
          if (job == null || job.snr_thr != snr_thr + 16'h0080 || job.cfg_edge)
            fail("beam 0 block 0 does not carry the threshold committed for frame 0 as a start");
        end
        default: ;
      endcase
    endfunction

    // CARRY WRITE RESPONSES HELD ACROSS A JOB CHANGE
    // The last burst of each job's last tile is held in memory until 20 frames after the next
    // job of beam 0 pass 0 is released, so the two jobs run back to back. The response of the
    // job's last carry write (the 32nd of trials 992 to 1,023) is then held, and every later one
    // waits behind it, until 5,000 to 30,000 cycles after the next job has read a tile, so that
    // job's carry reads must wait. An earlier write of the last tile is not held, because the
    // back end would then stall on its remaining carry writes and the next job could not start.
    // A job whose last carry write is answered before the next job reads a tile gets no hold.
    // No hold starts in the last 400 frames of input, so that ingest has no dropped spectra
    // waiting at STOP, which loses their count (design review R27).
    // Further holds of 20,000 to 40,000 cycles come at random times inside jobs. The writer
    // stalls behind a held response, so ingest drops spectra, which the model is told on arrival.
    //
    // Three carry writes end in SLVERR at random frames of blocks 1 to 3, the last in a last
    // tile. The job of a failed write is given by the count of writes of its record, since every
    // job of the stream is searched and writes each record once. The model starts the job after
    // it cold.
    //
    // A carry read of trials 0 to 991 while a carry write of trials 992 to 1,023 of the same
    // stream awaits its B is a read of a later job than that write, because a job reads the
    // record of a trial before its tile and writes it after, in tile order. Such a read is
    // counted as a failure.
    localparam int LastTileTrial = 992;
    localparam int HoldReleaseMin = 5_000;
    localparam int HoldReleaseMax = 30_000;
    localparam int HoldMax = 120_000;
    localparam int CarryHoldErrors = 3;
    localparam int ChainRelease = 20;  // frames after the next job's release
    localparam int HoldQuietFrames = 400;

    int hold_lengths[$];  // memory cycles of each hold of a last-tile carry write
    int hold_next_reads[$];  // tile reads of the next job when it ended
    int hold_next_carry[$];  // memory cycles from the release to the next job's first carry read
    int random_holds = 0;
    int hold_lost = 0;
    int chain_holds = 0;
    bit holds_open = 1;
    bit input_sent = 0;
    int stream_bad = 0;  // carry reads of a later job while a last-tile write awaited its B
    int last_pending[int];  // last-tile carry writes awaiting B, by stream
    int carry_write_count[int];  // carry writes accepted, by record
    int last_tile_writes[int];  // carry writes of trials 992 to 1,023 accepted, by job
    int final_record = -1;  // record of the newest job's last carry write
    int first_tile_reads = 0;  // reads of trial region 0 since the last read of region 31
    longint latest_carry_read_at = -1;  // memory cycle of the newest carry read of trials 0 to 991
    izs_tb_err_rule hold_rules[$];
    int hold_rule_trial[$];
    int hold_rule_job[$];  // job of the failed write, -1 while not hit

    function bit [39:0] carry_base_addr();
      return model.mem_base + 40'(max_beams) * (40'd1 << 25);
    endfunction

    function int carry_record_of(bit [39:0] addr);
      bit [39:0] off = addr - carry_base_addr();
      if (longint'(off) >= longint'(max_beams) << 20) return -1;
      return int'(off >> 8);
    endfunction

    // Port tally of carry writes by record and stream, tile reads, and the stream check.
    task carry_hold_ports();
      int aw_record[$];
      forever begin
        @(posedge sif.clk);
        if (rif.rst_n !== 1'b1) continue;
        if (aif.awvalid === 1 && aif.awready === 1) begin
          int r = carry_record_of(aif.awaddr);
          aw_record.push_back(r);
          if (r >= 0) begin
            if (!carry_write_count.exists(r)) carry_write_count[r] = 0;
            carry_write_count[r]++;
            if ((r & 1023) >= LastTileTrial) begin
              int job = carry_write_count[r] - 1;
              if (!last_pending.exists(r >> 10)) last_pending[r>>10] = 0;
              last_pending[r>>10]++;
              if (!last_tile_writes.exists(job)) last_tile_writes[job] = 0;
              last_tile_writes[job]++;
              if (last_tile_writes[job] == 1024 - LastTileTrial) final_record = r;
            end
          end
        end
        if (aif.arvalid === 1 && aif.arready === 1) begin
          int r = carry_record_of(aif.araddr);
          int read_beam, read_pass, read_trial;
          int region = int'((aif.araddr - model.mem_base) >> 16) & 31;
          if (r < 0 && region == 31) first_tile_reads = 0;
          if (r < 0 && region == 0) first_tile_reads++;
          if (r >= 0 && (r & 1023) < LastTileTrial) latest_carry_read_at = mem.cycle;
          if (r >= 0 && (r & 1023) < LastTileTrial && last_pending.exists(r >> 10) && last_pending[r>>10] > 0) begin
            stream_bad++;
            void'(model.carry_lookup(aif.araddr, read_beam, read_pass, read_trial));
            if (stream_bad <= 10)
              $display("[%0d] carry read of beam %0d pass %0d trial %0d with %0d last-tile carry writes awaiting B",
                       cycle, read_beam, read_pass, read_trial, last_pending[r>>10]);
          end
        end
        if (aif.bvalid === 1 && aif.bready === 1 && aw_record.size() > 0) begin
          int r = aw_record.pop_front();
          if (r >= 0 && (r & 1023) >= LastTileTrial) last_pending[r>>10]--;
        end
      end
    endtask

    // Each job's last tile waits for the next job's release. The first read of the last burst
    // of slot m mod 4 after job m - 1's release is job m's own.
    task carry_hold_chain();
      for (int m = 0; (m + 2) * Block + ChainRelease < frames; m++) begin
        bit [39:0] addr = last_burst(m % 4, 31);
        izs_tb_burst held = null;
        while (held == null) begin
          @(negedge sif.clk);
          foreach (mem.r_list[i]) if (mem.r_list[i].addr == addr && mem.r_list[i].beat == 0) held = mem.r_list[i];
        end
        held.ready_at = longint'(1) << 61;
        $display("[%0d] holding job %0d's read at %h until frame %0d", cycle, m, addr, (m + 2) * Block + ChainRelease);
        // STOP clears the model's frame count
        while (model.frame < (m + 2) * Block + ChainRelease && !input_sent) @(posedge sif.clk);
        held.ready_at = mem.cycle + 200;
        chain_holds++;
      end
    endtask

    // Holds the last carry write of each job, and random ones inside jobs.
    task carry_hold_bresp();
      int held_job = -1;
      longint next_random = mem.cycle + $urandom_range(250_000, 450_000);
      forever begin
        izs_tb_burst held = null;
        longint start;
        int trial = -1;
        @(negedge sif.clk);
        foreach (mem.b_q[i]) begin
          int r = carry_record_of(mem.b_q[i].addr);
          if (r < 0 || r != final_record || held != null || (mem.b_busy && i == 0) ||
              mem.b_q[i].ready_at > longint'(1) << 60 || carry_write_count[r] - 1 <= held_job)
            continue;
          // The hold waits for the next job's first tile read. That job's release may need a
          // block response queued behind this one.
          if (!holds_open || first_tile_reads == 0 || model.find_job(0, 0, carry_write_count[r]) == null) continue;
          held_job = carry_write_count[r] - 1;
          held = mem.b_q[i];
          trial = r & 1023;
        end
        if (held == null && mem.cycle >= next_random && holds_open && mem.b_q.size() > 0 &&
            !(mem.b_busy && mem.b_q.size() == 1))
          held = mem.b_q[$];
        if (held == null) continue;
        start = mem.cycle;
        held.ready_at = longint'(1) << 61;
        if (trial >= 0) begin
          longint release_at = -1;
          $display("[%0d] holding the response of job %0d's carry write of trial %0d on memory cycle %0d, %0d tile reads of the next job so far",
                   cycle, held_job, trial, start, first_tile_reads);
          while (release_at < 0 || mem.cycle < release_at) begin
            if (release_at < 0 && first_tile_reads > 0) begin
              release_at = mem.cycle + $urandom_range(HoldReleaseMin, HoldReleaseMax);
              $display("[%0d] the next job reads tiles on memory cycle %0d, %0d cycles into the hold", cycle, mem.cycle,
                       mem.cycle - start);
            end
            if (mem.cycle >= start + HoldMax) break;
            @(negedge sif.clk);
          end
          held.ready_at = mem.cycle;
          hold_lengths.push_back(int'(mem.cycle - start));
          hold_next_reads.push_back(first_tile_reads);
          $display("[%0d] response released on memory cycle %0d after %0d cycles, %0d tile reads of the next job, %0d responses waiting",
                   cycle, mem.cycle, mem.cycle - start, first_tile_reads, mem.b_q.size());
          fork
            automatic longint released = mem.cycle;
            automatic longint seen = latest_carry_read_at;
            begin
              while (latest_carry_read_at == seen && mem.cycle < released + HoldMax) @(negedge sif.clk);
              if (latest_carry_read_at == seen) begin
                hold_next_carry.push_back(-1);
                $display("[%0d] no carry read in the %0d cycles after the release", cycle, HoldMax);
              end else begin
                hold_next_carry.push_back(int'(latest_carry_read_at - released));
                $display("[%0d] first carry read after the release on memory cycle %0d", cycle, latest_carry_read_at);
              end
            end
          join_none
        end else begin
          int length = $urandom_range(20_000, 40_000);
          random_holds++;
          $display("[%0d] holding the response of %h for %0d cycles", cycle, held.addr, length);
          repeat (length) @(negedge sif.clk);
          held.ready_at = mem.cycle;
        end
        next_random = mem.cycle + $urandom_range(250_000, 450_000);
      end
    endtask

    // Arms the error rules at random frames and marks the job after each failed write cold.
    task carry_hold_errors();
      int at[$];
      // one error per block of input from block 1, so that each hits another job
      for (int n = 0; n < CarryHoldErrors; n++) at.push_back($urandom_range((n + 1) * Block + 100, (n + 2) * Block - 100));
      foreach (at[n]) begin
        izs_tb_err_rule rule = new();
        int trial = n == CarryHoldErrors - 1 ? $urandom_range(LastTileTrial, 1023) : $urandom_range(0, LastTileTrial - 1);
        wait (model.frame >= at[n]);
        rule.is_read = 0;
        rule.lo = carry_base_addr() + 40'(trial << 8);
        rule.hi = rule.lo + 255;
        mem.rules.push_back(rule);
        hold_rules.push_back(rule);
        hold_rule_trial.push_back(trial);
        hold_rule_job.push_back(-1);
        $display("[%0d] frame %0d: the next carry write of trial %0d ends in SLVERR", cycle, model.frame, trial);
        fork
          automatic int k = n;
          automatic int t = trial;
          automatic izs_tb_err_rule watched = rule;
          begin
            izs_job next;
            while (watched.hits == 0) @(negedge sif.clk);
            // the tally of this write is taken on the same rising edge
            hold_rule_job[k] = carry_write_count[t] - 1;
            $display("[%0d] carry write of trial %0d by job %0d accepted on memory cycle %0d, to be answered with SLVERR, job %0d starts cold",
                     cycle, t, hold_rule_job[k], mem.cycle, hold_rule_job[k] + 1);
            while (model.find_job(0, 0, hold_rule_job[k] + 1) == null && model.frame < frames) @(posedge sif.clk);
            next = model.find_job(0, 0, hold_rule_job[k] + 1);
            if (next != null) next.cold_start = 1;
          end
        join_none
      end
    endtask

    task carry_hold_test();
      longint start = cycle;
      fork
        carry_hold_ports();
        carry_hold_chain();
        carry_hold_bresp();
        carry_hold_errors();
      join_none
      for (int f = 0; f < frames; f++) begin
        longint t = model.frame + 1;
        while (cycle < start + longint'(f) * frame_cycles) @(posedge sif.clk);
        if (f == frames - HoldQuietFrames) holds_open = 0;
        for (int b = 0; b < beams; b++) begin
          byte unsigned data[Channels];
          int drops_at_start = drop_arrivals;
          int lost;
          gen.spectrum(b, t, data);
          source.send(b, SpecBeats, data);
          repeat (DropWindow) @(posedge sif.clk);
          lost = drop_arrivals - drops_at_start;
          if (lost > 1) fail($sformatf("%0d drops on arrival within one spectrum", lost));
          if (lost != 0) hold_lost++;
          model.spectrum(b, SpecBeats, data, lost != 0);
        end
      end
      input_sent = 1;
    endtask

    function void carry_hold_checks();
      int waited = 0;
      foreach (hold_next_reads[i]) if (hold_next_reads[i] > 0) waited++;
      $display("  %0d last-tile holds (cycles:%s), %0d of them with tile reads of the next job, first carry read after the release (cycles, -1 none):%s",
               hold_lengths.size(), join_ints(hold_lengths), waited, join_ints(hold_next_carry));
      $display("  %0d chained tile holds, %0d random holds, %0d spectra dropped", chain_holds, random_holds, hold_lost);
      foreach (hold_rules[n]) begin
        izs_job writer = model.find_job(0, 0, hold_rule_job[n]);
        $display("  carry write error %0d: trial %0d, job %0d, record written %0d times by %0d jobs released",
                 n, hold_rule_trial[n], hold_rule_job[n],
                 carry_write_count.exists(hold_rule_trial[n]) ? carry_write_count[hold_rule_trial[n]] : 0,
                 model.released.size());
        if (hold_rules[n].hits != 1) fail($sformatf("carry write error %0d hit %0d times", n, hold_rules[n].hits));
        else if (writer == null || !writer.evaluated)
          fail($sformatf("carry write error %0d: job %0d was not searched", n, hold_rule_job[n]));
        else if (carry_write_count[hold_rule_trial[n]] != model.released.size())
          fail($sformatf("record of trial %0d written %0d times by %0d jobs, so its failed write has no sure job",
                         hold_rule_trial[n], carry_write_count[hold_rule_trial[n]], model.released.size()));
      end
      foreach (model.released[i])
        if (!model.released[i].any_live || !sb.own_summary.exists(model.released[i].name()))
          fail($sformatf("%s skipped or shed, so a failed carry write cannot be given its job",
                         model.released[i].name()));
      if (stream_bad > 0)
        fail($sformatf("%0d carry reads while a last-tile carry write of the job before awaited its B", stream_bad));
      if (waited == 0) fail("no job read a tile while the last carry writes of the job before were held");
    endfunction

    function string join_ints(int values[$]);
      string text = "";
      foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
      return text;
    endfunction
