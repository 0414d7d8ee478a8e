// Monitors of the correlator testbench

  // ring writes win the port, so ready drops during writes and at random
  always @(negedge clk) begin
    ring_req_ready <= !ring_writing && ((env.ring_rnd() % 1000) >= ring_busy_permille);
  end

  always @(posedge clk) begin
    ring_rsp_valid <= 1'b0;
    if (rst_n && ring_req_valid && ring_req_ready) begin
      ring_rsp_valid <= 1'b1;
      ring_rsp <= mgb_ring_rsp_t'(ring_mem[ring_req.addr]);
      if (!slot_busy[ring_req.addr[7:6]]) begin
        env.fail($sformatf("ring read of slot %0d, which holds no ready block", ring_req.addr[7:6]
                 ));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      if (slot_busy[release_slot]) begin
        slot_busy[release_slot] = 1'b0;
        release_cycles.push_back(cycle);
      end else if (lost_slot_given[release_slot] > 0) begin
        lost_slot_given[release_slot]--;
      end else begin
        env.fail($sformatf("release of slot %0d, which holds no block", release_slot));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (block_valid && block_ready) block_fire++;
      if (commit_req_valid && commit_req_ready) commit_fire++;
      if (commit_rsp_valid) begin
        commit_rsp_count++;
        last_commit_rsp = commit_rsp;
      end
      if (cmd_req_valid && cmd_req_ready) cmd_fire++;
      if (cmd_rsp_valid) begin
        cmd_rsp_count++;
        last_cmd_rsp = cmd_rsp;
      end
      if (cm_host_req_valid && cm_host_req_ready) cm_fire++;
      if (cm_host_rsp_valid) begin
        cm_rsp_count++;
        last_cm_rdata = cm_host_rsp.rdata;
      end
    end
  end

  // loop engine stand-in: after an item it takes nothing for up to 4 cycles, after a
  // hardware-loop dump for up to 48, and it often uses the whole gap
  always @(negedge clk) begin
    item_ready <= rst_n && (cycle - last_item_accept >= item_gap);
  end

  always @(posedge clk) begin
    if (rst_n && item_valid && item_ready) begin
      items_taken++;
      last_item_accept = cycle;
      if (item.kind == LoopItemRecord && item.rec.ring == RingDump && item.hw_loop)
        item_gap = (env.loop_rnd() % 2 == 0) ? 48 : 1 + env.loop_rnd() % 48;
      else item_gap = (env.loop_rnd() % 2 == 0) ? 4 : 1 + env.loop_rnd() % 4;
      env.check_item(item);
      if (model_off) env.loop_stand_in(item);
    end
  end

  // commands of the stand-in, at most one a cycle, in the order they fall due
  always @(posedge clk) begin
    loop_cmd_valid <= 1'b0;
    if (rst_n && scheduled_cmds.size() != 0 && scheduled_cmds[0].due <= cycle) begin
      loop_cmd_valid <= 1'b1;
      loop_cmd <= scheduled_cmds[0].cmd;
      loop_cmd_cycle[scheduled_cmds[0].cmd.channel] = cycle;
      void'(scheduled_cmds.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && rec_valid) env.take_record(rec, item.carrier_rate, item.code_rate);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (mode_req_valid && mode_req_ready) begin
        mode_fire++;
        last_mode_req = mode_req;
      end
      if (mode_rsp_valid) begin
        mode_rsp_count++;
        last_mode_rsp = mode_rsp;
        if (mode_rsp.status == RspOk) begin
          mode_waiting[last_mode_req.channel] = 1'b1;
          mode_waiting_hw[last_mode_req.channel] = last_mode_req.hw_loop;
        end
      end
    end
  end

  // command accounting, from the handshakes, responses and records alone
  always @(posedge clk) begin
    if (!rst_n) begin
      env.accounting_reset();
    end else begin
      if (block_valid && block_ready && block_tag.blk.kind == BlockRestart)
        restart_markers_taken.push_back(cycle);
      if (commit_req_valid && commit_req_ready) env.note_commit_fire(commit_req);
      if (commit_rsp_valid) env.note_commit_response(commit_rsp);
      if (cmd_req_valid && cmd_req_ready) env.note_command_fire(cmd_req);
      if (cmd_rsp_valid) env.note_command_response(cmd_rsp);
      if (rec_valid) env.account_record(rec);
    end
  end

  always @(posedge clk) begin
    if (rst_n && chan_error_irq) error_irq_cycles++;
  end

  always @(posedge clk) begin
    if (rst_n && cm_host_req_valid && cm_host_req_ready && cm_host_req.we) begin
      for (int b = 0; b < 4; b++) begin
        if (cm_host_req.wstrb[b])
          code_shadow[cm_host_req.addr][8*b+:8] <= cm_host_req.wdata[8*b+:8];
      end
    end
  end

  // deepest use of the correlator's item buffer, for the report
  always @(posedge clk) begin
    if (rst_n && int'(`TB_CORR_CORE.buffer_level) > max_buffer_level)
      max_buffer_level = int'(`TB_CORR_CORE.buffer_level);
  end
