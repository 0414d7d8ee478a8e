// Record path under a slow memory port

// All 64 channels dump and latch in one block, and keep latching in every
// block after it, while the memory takes an AW or a W beat in one cycle of
// ten. Every record offered to a ring must be in memory, bit-exact against
// the model, or counted in that ring's DROPS, with a sequence gap for it.
task automatic test_record_slow_axi();
  /*verilator no_inline_task*/
  longint unsigned done_first;
  longint unsigned epoch_sample;
  bit [31:0] start_sequence[NumRings];
  bit [31:0] end_sequence[NumRings];
  bit [31:0] ring_drops[NumRings];
  bit [31:0] queue_drops;
  int unsigned offered_total = 0;
  int unsigned drops_total = 0;
  int unsigned meas_at_epoch = 0;

  select_front_end(1'b0);
  add_ca_sats(8);
  bring_up(1'b0);
  allow_sequence_gaps = 1'b1;
  for (int r = 0; r < NumRings; r++) reg_read(ring_reg(r, RingSequence), start_sequence[r]);

  read_block_index(done_first);
  commit_all_one_block(64, done_first + 40, 10);
  wait_channels_enabled(64);
  mem.aw_ready_percent = 10;
  mem.w_ready_percent = 10;
  sync_lag = 8;

  // The second code epoch of every channel falls in one block (see
  // record_latency), and the measurement schedule starts on that block's
  // first sample and repeats every block.
  epoch_sample = (512 * (done_first + 40) + 40040 + 260) & ~longint'(511);
  set_epochs(1'b1, epoch_sample, 512);
  while (fe_samples() <= epoch_sample) fe_cycles(16);
  run_blocks(24);
  finish_stream();

  // Every offered record is in memory or counted as dropped
  reg_read(RegQueueDrops, queue_drops);
  for (int r = 0; r < NumRings; r++) begin
    int unsigned offered;
    int unsigned trailing;
    reg_read(ring_reg(r, RingSequence), end_sequence[r]);
    reg_read(ring_reg(r, RingDrops), ring_drops[r]);
    offered = end_sequence[r] - start_sequence[r];
    trailing = end_sequence[r] - rings[r].next_sequence[31:0];
    offered_total += offered;
    drops_total += ring_drops[r];
    note($sformatf("ring %0d: %0d offered, %0d in memory, %0d dropped (%0d gaps, %0d at the end)", r,
                   offered, rings[r].records, ring_drops[r], rings[r].gaps, trailing));
    expect_true(offered == rings[r].records + ring_drops[r],
                $sformatf("ring %0d: %0d records offered, %0d in memory and %0d dropped", r, offered,
                          rings[r].records, ring_drops[r]));
    expect_true(rings[r].gaps + trailing == ring_drops[r],
                $sformatf("ring %0d: DROPS %0d but %0d sequence numbers missing", r, ring_drops[r],
                          rings[r].gaps + trailing));
    expect_true(matched[r] == rings[r].records,
                $sformatf("ring %0d: %0d of %0d records in memory match the model", r, matched[r],
                          rings[r].records));
    expect_true(model_dropped[r] + model.pending(mgb_ring_e'(r)) == ring_drops[r],
                $sformatf("ring %0d: the model has %0d records that never reached memory, DROPS %0d",
                          r, model_dropped[r] + model.pending(mgb_ring_e'(r)), ring_drops[r]));
  end
  note($sformatf("%0d records offered, %0d dropped, QUEUE_DROPS %0d", offered_total, drops_total,
                 queue_drops));
  expect_true(queue_drops == drops_total, $sformatf("QUEUE_DROPS %0d but %0d records dropped",
                                                    queue_drops, drops_total));
  expect_true(drops_total == 0 || irq_seen[IrqRecordDrop], "records dropped with no RECORD_DROP interrupt");

  // The heavy block was really offered: 64 dumps and 64 measurements at the epoch
  foreach (seen_meas[k]) if (seen_meas[k].beat1 == epoch_sample) meas_at_epoch++;
  expect_true(end_sequence[0] - start_sequence[0] >= 64, "fewer than 64 dumps offered");
  expect_true(end_sequence[1] - start_sequence[1] >= 64 * 20, "fewer than 20 epochs of measurement records");
  note($sformatf("%0d measurement records of the first epoch in memory", meas_at_epoch));
endtask
