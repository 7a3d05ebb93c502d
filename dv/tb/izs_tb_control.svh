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
      return test inside {"desc_loss", "stop_frame", "stop_shed", "stop_held", "kill_half"};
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
          pass_en = 4'b0011;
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
                     cif.tdata[FlagShed] ? "SHED" : "job", cif.tdata[13:8], cif.tdata[15:14],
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
            for (int b = 0; b < beams; b++) mem.hold_buffers.push_back(16 * b);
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
        "kill_half": begin
          $display("  buffer writes meeting outstanding reads of the same buffer %0d, reads held for a write %0d, SHED summaries %0d",
                   mem.buffer_meetings, mem.held_reads, sb.shed_summaries);
          if (mem.buffer_meetings == 0) fail("no buffer was written while reads of it were outstanding");
          if (sb.shed_summaries == 0) fail("no job was shed");
        end
        default: ;
      endcase
    endfunction
