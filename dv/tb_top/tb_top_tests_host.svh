// Host NCO commands at the top: next-visit, late and replaced commands, and commands racing a commit

// ---------------------------------------------------------------- command bookkeeping
// Each accepted command waits here until the engine reports what became of
// it. The model gets it just before the block of that report: applied there
// (command_at), dropped there as stale (another generation), or cancelled
// there by the channel's commit. Whether that outcome was allowed is decided
// from BLOCK_INDEX read before and after the CMD_ISSUE write.
typedef struct {
  mgb_cmd_req_t    req;
  int unsigned     epoch;
  longint unsigned done_before;
  longint unsigned done_after;
  bit              races_commit;
  longint unsigned commit_block;
  bit              replaced;
  bit              resolved;
  bit              posted;
  int              code;
  longint unsigned block;
  bit              late;
} host_command_t;

host_command_t host_commands[$];
bit            host_check_on;
int unsigned   host_event_scan;
int unsigned   host_outcomes[3];

function automatic int outcome_slot(int code);
  return code == EvCommandApplied ? 0 : code == EvCommandStale ? 1 : 2;
endfunction

// Ties each command event to the oldest open command of its channel
function automatic void resolve_host_events();
  while (host_event_scan < seen_events.size()) begin
    mgb_record_t ev = seen_events[host_event_scan];
    int code = int'(ev.beat2[7:0]);
    int c = int'(ev.header.channel);
    int found = -1;
    host_event_scan++;
    if (code != EvCommandApplied && code != EvCommandStale && code != EvCommandCancelled) continue;
    foreach (host_commands[k])
      if (found < 0 && !host_commands[k].resolved && !host_commands[k].replaced &&
          int'(host_commands[k].req.channel) == c)
        found = k;
    if (found < 0) begin
      fail($sformatf("event %0d of channel %0d at block %0d with no open command", code, c, ev.beat1));
      continue;
    end
    host_commands[found].resolved = 1'b1;
    host_commands[found].code = code;
    host_commands[found].block = ev.beat1;
    host_commands[found].late = ev.header.flags[EventFlagLate];
    host_outcomes[outcome_slot(code)]++;
  end
endfunction

// Called by the block stream before the model steps a block
function automatic void post_host_commands(longint unsigned block);
  if (!host_check_on) return;
  resolve_host_events();
  foreach (host_commands[k]) begin
    host_command_t item = host_commands[k];
    int status;
    if (item.posted || !item.resolved || item.epoch != model_epoch || item.block != block) continue;
    host_commands[k].posted = 1'b1;
    case (item.code)
      EvCommandApplied: status = model.command_at(item.req, block);
      // any generation but the channel's current one makes the model drop it
      EvCommandStale: status = model.command(item.req, (int'(model.channel(item.req.channel).generation) + 1) % 256);
      default: status = model.command(item.req);
    endcase
    if (status != CommandOk)
      fail($sformatf("model refuses command of channel %0d (status %0d) that the engine took", item.req.channel,
                     status));
  end
endfunction

// Sets up a command, waits for the given front-end sample and issues it
task automatic timed_command(int channel, logic [31:0] carrier_rate, logic [31:0] code_rate,
                             longint unsigned target, bit next_visit, longint unsigned at_sample,
                             bit races_commit = 1'b0, longint unsigned commit_block = 0);
  /*verilator no_inline_task*/
  host_command_t item;
  reg_write(RegCmdCarrierRate, carrier_rate);
  reg_write(RegCmdCodeRate, code_rate);
  reg_write(RegCmdBlockLo, target[31:0]);
  reg_write(RegCmdBlockHi, 32'(target[54:32]));
  while (fe_samples() < at_sample) @(posedge clk);
  item = '{default: '0};
  read_block_index(item.done_before);
  reg_write(RegCmdIssue, {23'd0, next_visit, 2'd0, 6'(channel)});
  read_block_index(item.done_after);
  item.req = '0;
  item.req.channel = 6'(channel);
  item.req.carrier_rate = carrier_rate;
  item.req.code_rate = code_rate;
  item.req.target = 55'(target);
  item.req.next_visit = next_visit;
  item.epoch = stream_epoch_now();
  item.races_commit = races_commit;
  item.commit_block = commit_block;
  host_commands.push_back(item);
endtask

function automatic bit channel_open(int channel);
  resolve_host_events();
  foreach (host_commands[k])
    if (int'(host_commands[k].req.channel) == channel && !host_commands[k].resolved && !host_commands[k].replaced)
      return 1'b1;
  return 1'b0;
endfunction

task automatic wait_channel_settled(int channel);
  /*verilator no_inline_task*/
  int unsigned tries = 0;
  while (channel_open(channel) && tries < 20) begin
    run_blocks(1);
    tries++;
  end
  if (channel_open(channel)) fail($sformatf("command of channel %0d never reported", channel));
endtask

// Checks every outcome against the ordering rules of the interface document.
// A command is accepted between the two BLOCK_INDEX reads, so the first visit
// that starts after it belongs to block done_before + 1 to done_after + 2.
function automatic void check_host_commands();
  resolve_host_events();
  foreach (host_commands[k]) begin
    host_command_t item = host_commands[k];
    longint unsigned first = item.done_before + 1;
    longint unsigned last = item.done_after + 2;
    string name = $sformatf("command %0d of channel %0d (target %0d%s, BLOCK_INDEX %0d..%0d)", k,
                            item.req.channel, item.req.target, item.req.next_visit ? ", next visit" : "",
                            item.done_before, item.done_after);
    if (item.replaced) begin
      expect_true(!item.resolved, $sformatf("%s was replaced but reported", name));
      continue;
    end
    if (!item.resolved) begin
      fail($sformatf("%s never reported", name));
      continue;
    end
    if (!item.posted) fail($sformatf("%s reported at block %0d that the model never reached", name, item.block));
    if (item.races_commit)
      note($sformatf("%s, commit at %0d: event %0d at block %0d", name, item.commit_block, item.code, item.block));
    case (item.code)
      EvCommandApplied: begin
        if (item.req.next_visit) begin
          expect_true(item.block >= first && item.block <= last && !item.late,
                      $sformatf("%s applied at block %0d late %0b", name, item.block, item.late));
        end else if (item.block == item.req.target) begin
          expect_true(!item.late && item.req.target >= first,
                      $sformatf("%s applied on its target late %0b", name, item.late));
        end else begin
          expect_true(item.block > item.req.target && item.block >= first && item.block <= last && item.late,
                      $sformatf("%s applied at block %0d late %0b", name, item.block, item.late));
        end
        if (item.races_commit)
          expect_true(item.block > item.commit_block,
                      $sformatf("%s applied at block %0d, not after the commit's block %0d", name, item.block,
                                item.commit_block));
      end
      EvCommandStale: begin
        expect_true(item.races_commit && item.block == item.commit_block + 1 && item.block >= first &&
                    item.block <= last,
                    $sformatf("%s stale at block %0d with no commit just before", name, item.block));
      end
      default: begin
        expect_true(item.races_commit && item.block == item.commit_block && item.done_before < item.commit_block,
                    $sformatf("%s cancelled at block %0d (commit at %0d)", name, item.block, item.commit_block));
      end
    endcase
  end
  note($sformatf("%0d commands: %0d applied, %0d stale, %0d cancelled", host_commands.size(), host_outcomes[0],
                 host_outcomes[1], host_outcomes[2]));
endfunction

function automatic logic [31:0] ca_code_rate(real doppler);
  return code_rate_of(CaChipRate * (1.0 + doppler / 1575.42e6), fs_model);
endfunction

// ---------------------------------------------------------------- host_next_visit
// Commands of every kind go to four running channels at random points of a
// block. Next-visit commands have their block registers in the past or far
// ahead, late commands name a block that has passed, and the others name the
// next block, which races its visit, or a block far enough ahead to apply on
// target. A far command is replaced by a next-visit one, and a command to a
// disabled channel is refused.
task automatic test_host_next_visit();
  /*verilator no_inline_task*/
  longint unsigned done;
  bit [31:0] status;
  int unsigned kinds[6] = '{0, 0, 0, 0, 0, 0};
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  host_check_on = 1'b1;
  read_block_index(done);
  for (int c = 0; c < 4; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, 1);
  wait_channels_enabled(4);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 301, 1024 + 3);
  run_blocks(4);
  for (int i = 0; i < test_blocks(48); i++) begin
    int c = i % 4;
    int kind = (i / 4 + c) % 6;
    real doppler = -3100.0 + 830.0 * c + 7.0 * real'(i % 9) - 28.0;
    longint unsigned at_sample;
    wait_channel_settled(c);
    read_block_index(done);
    at_sample = 512 * (fe_samples() / 512 + 1) + longint'($urandom_range(500));
    kinds[kind]++;
    case (kind)
      0: timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), 0, 1'b1, at_sample);
      1: timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), done + 100000, 1'b1,
                       at_sample);
      2: timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), done - 3, 1'b0, at_sample);
      3: timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), done + 1, 1'b0, at_sample);
      4: timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), done + 6, 1'b0, at_sample);
      default: begin
        timed_command(c, carrier_rate_of(doppler + 40.0, fs_model), ca_code_rate(doppler), done + 60, 1'b0,
                      at_sample);
        host_commands[host_commands.size() - 1].replaced = 1'b1;
        reg_read(RegChanStatusBase + 16'(4 * c), status);
        expect_true(status[ChanStatusCommandBit],
                    $sformatf("CHAN_STATUS %0d reads %08h with a command for block %0d pending", c, status, done + 60));
        timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), 0, 1'b1, fe_samples());
      end
    endcase
    run_blocks(1);
  end
  issue_command(10, carrier_rate_of(10.0, fs_model), ca_code_rate(0.0), done + 5, 1'b1, AxilSlvErr);
  for (int c = 0; c < 4; c++) wait_channel_settled(c);
  run_blocks(6);
  finish_stream();
  check_host_commands();
  foreach (kinds[k]) expect_true(kinds[k] > 0, $sformatf("no command of kind %0d issued", k));
  expect_true(host_outcomes[0] >= 40, "too few commands applied");
  expect_true(host_outcomes[1] == 0 && host_outcomes[2] == 0, "commands stale or cancelled with no commit");
endtask

// ---------------------------------------------------------------- host_command_race
// Each trial commits a channel for block b and issues a command to the same
// channel at a point that sweeps across the start of that channel's visit of
// b. A command accepted before the visit started is cancelled by the commit.
// One accepted after it applies at b + 1, late if its target has passed, or
// is dropped there as stale if it still carries the old generation.
task automatic test_host_command_race();
  /*verilator no_inline_task*/
  longint unsigned done, b;
  int prns[4] = '{1, 5, 9, 13};
  int trials = test_blocks(64);
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  host_check_on = 1'b1;
  read_block_index(done);
  for (int c = 0; c < 4; c++) commit_ca(c, c, prns[c], done + 4, 0.0, 0.0, 0.0, 1);
  wait_channels_enabled(4);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 129, 2048 + 5);
  run_blocks(4);
  for (int i = 0; i < trials; i++) begin
    int c = i % 4;
    real doppler = -3100.0 + 830.0 * c + 11.0 * real'(i % 7) - 33.0;
    longint unsigned target;
    bit next_visit = 1'b0;
    longint unsigned offset = 9 * c + 3 * (i / 4);
    wait_channel_settled(c);
    wait_commit_room();
    read_block_index(done);
    b = done + 3;
    commit_ca(c, c, prns[c], b, 15.0 * real'(i % 3), 0.0, 0.0, 1);
    case (i / 4 % 4)
      0: target = b;
      1: target = b + 1;
      2: target = b - 2;
      default: begin
        target = 0;
        next_visit = 1'b1;
      end
    endcase
    timed_command(c, carrier_rate_of(doppler, fs_model), ca_code_rate(doppler), target, next_visit,
                  512 * (b + 1) + offset, 1'b1, b);
  end
  for (int c = 0; c < 4; c++) wait_channel_settled(c);
  run_blocks(6);
  finish_stream();
  check_host_commands();
  expect_true(host_outcomes[2] > 0, "no command was accepted before the commit's visit");
  expect_true(host_outcomes[0] > 0, "no command was accepted after the commit's visit started");
  if (host_outcomes[1] == 0)
    note("no raced command carried the old generation, so no stale report was seen");
endtask
