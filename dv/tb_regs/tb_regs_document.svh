// Interface document tables for the acquisition window, the acquisition
// events, the loop results of the records and the profile words. The values
// are typed here from the document's tables, bit ranges as [hi:lo], and
// stand for the document wherever no package constant exists.
longint document[string];

// Register field, mask in place
function automatic void doc_bits(string prefix, int hi, int lo);
  document[{prefix, "_SHIFT"}] = lo;
  document[{prefix, "_MASK"}]  = bits(hi - lo + 1) << lo;
endfunction

// Record field, mask at bit 0 for MGB_FIELD
function automatic void doc_record(string prefix, int hi, int lo);
  document[{prefix, "_SHIFT"}] = lo;
  document[{prefix, "_MASK"}]  = bits(hi - lo + 1);
endfunction

function automatic void doc_mask(string name, int hi, int lo);
  document[name] = bits(hi - lo + 1) << lo;
endfunction

function automatic void doc_bit(string name, int bit_index);
  document[name] = 64'd1 << bit_index;
endfunction

function automatic void doc_profile(string field, int word, int hi, int lo);
  document[{"MGB_PROFILE_", field, "_WORD"}] = word;
  doc_bits({"MGB_PROFILE_", field}, hi, lo);
endfunction

function automatic void type_document();
  // Acquisition engine window
  document["MGB_ACQ_WINDOW"] = 'h0B00;
  document["MGB_ACQ_WINDOW_END"] = 'h0BFF;
  document["MGB_REG_ACQ_CAPTURE_BLOCK_LO"] = 'h0B00;
  document["MGB_REG_ACQ_CAPTURE_BLOCK_HI"] = 'h0B04;
  document["MGB_REG_ACQ_CAPTURE_CFG"] = 'h0B08;
  document["MGB_REG_ACQ_CAPTURE_CTRL"] = 'h0B0C;
  document["MGB_REG_ACQ_STATUS"] = 'h0B10;
  document["MGB_REG_ACQ_SNAPSHOT_INDEX_LO"] = 'h0B14;
  document["MGB_REG_ACQ_SNAPSHOT_INDEX_HI"] = 'h0B18;
  document["MGB_REG_ACQ_FIRST_BIN"] = 'h0B20;
  document["MGB_REG_ACQ_BIN_STEP"] = 'h0B24;
  document["MGB_REG_ACQ_SEARCH_CFG"] = 'h0B28;
  document["MGB_REG_ACQ_CODE_RATE"] = 'h0B2C;
  document["MGB_REG_ACQ_WINDOW_INDEX"] = 'h0B30;
  document["MGB_REG_ACQ_WINDOW_FRAC"] = 'h0B34;
  document["MGB_REG_ACQ_SEARCH_CTRL"] = 'h0B38;
  document["MGB_REG_ACQ_SEARCH_CYCLES"] = 'h0B3C;
  document["MGB_REG_ACQ_CODE_SELECT"] = 'h0B40;
  document["MGB_REG_ACQ_CODE_SIGNAL"] = 'h0B44;
  document["MGB_REG_ACQ_CODE_LFSR1_INIT"] = 'h0B48;
  document["MGB_REG_ACQ_CODE_LFSR2_INIT"] = 'h0B4C;
  document["MGB_REG_ACQ_CODE_MEM_BASE"] = 'h0B50;
  document["MGB_REG_ACQ_RESULT_SELECT"] = 'h0B60;
  document["MGB_REG_ACQ_RESULT_INFO"] = 'h0B64;
  document["MGB_REG_ACQ_RESULT_NOISE"] = 'h0B68;
  document["MGB_REG_ACQ_RESULT_PEAK0_VALUE"] = 'h0B70;
  document["MGB_REG_ACQ_RESULT_PEAK0_CELL"] = 'h0B74;
  document["MGB_ACQ_RESULT_PEAK_STRIDE"] = 8;
  document["MGB_REG_ACQ_RESULT_PEAK_VALUE(3)"] = 'h0B70 + 8 * 3;
  document["MGB_REG_ACQ_RESULT_PEAK_CELL(3)"] = 'h0B74 + 8 * 3;

  // Acquisition register fields
  doc_bits("MGB_ACQ_CAPTURE_CFG_DECIMATION", 4, 0);
  doc_bits("MGB_ACQ_CAPTURE_CFG_REQUANT", 10, 8);
  doc_bit("MGB_ACQ_CAPTURE_CTRL_ARM", 0);
  doc_bit("MGB_ACQ_CAPTURE_CTRL_CANCEL", 1);
  doc_bit("MGB_ACQ_CAPTURE_CTRL_DUMP", 2);
  doc_bit("MGB_ACQ_STATUS_ARMED", 0);
  doc_bit("MGB_ACQ_STATUS_CAPTURING", 1);
  doc_bit("MGB_ACQ_STATUS_SNAPSHOT_VALID", 2);
  doc_bit("MGB_ACQ_STATUS_BUSY", 3);
  doc_bit("MGB_ACQ_STATUS_DONE", 4);
  doc_bit("MGB_ACQ_STATUS_ABORTED", 5);
  doc_bit("MGB_ACQ_STATUS_DUMPING", 6);
  doc_bits("MGB_ACQ_STATUS_OUTCOME", 10, 8);
  doc_bits("MGB_ACQ_STATUS_CODES_FINISHED", 21, 16);
  document["MGB_ACQ_OUTCOME_NONE"] = 0;
  document["MGB_ACQ_OUTCOME_COMPLETE"] = 1;
  document["MGB_ACQ_OUTCOME_GAP"] = 2;
  document["MGB_ACQ_OUTCOME_LATE"] = 3;
  document["MGB_ACQ_OUTCOME_CANCELLED"] = 4;
  document["MGB_ACQ_OUTCOME_RESTART"] = 5;
  document["MGB_ACQ_OUTCOME_OVERRUN"] = 6;
  doc_mask("MGB_ACQ_FIRST_BIN_MASK", 23, 0);
  doc_mask("MGB_ACQ_BIN_STEP_MASK", 23, 0);
  doc_bits("MGB_ACQ_SEARCH_CFG_BINS", 6, 0);
  doc_bits("MGB_ACQ_SEARCH_CFG_CODES", 13, 8);
  doc_bit("MGB_ACQ_SEARCH_CFG_SEGMENT", 16);
  doc_bits("MGB_ACQ_SEARCH_CFG_SEGMENTS", 29, 24);
  document["MGB_ACQ_BINS_MAX"] = 64;
  document["MGB_ACQ_CODES_MAX"] = 32;
  document["MGB_ACQ_SEGMENTS_MAX"] = 63;
  document["MGB_ACQ_SEGMENT_CODE_LENGTH_MIN"] = 2048;
  doc_mask("MGB_ACQ_WINDOW_INDEX_MASK", 23, 0);
  doc_bit("MGB_ACQ_SEARCH_CTRL_START", 0);
  doc_bit("MGB_ACQ_SEARCH_CTRL_ABORT", 1);
  doc_mask("MGB_ACQ_CODE_SELECT_MASK", 4, 0);
  doc_mask("MGB_ACQ_CODE_SIGNAL_MASK", 2, 0);
  doc_mask("MGB_ACQ_CODE_MEM_BASE_MASK", 8, 0);
  doc_mask("MGB_ACQ_RESULT_SELECT_MASK", 4, 0);
  doc_bits("MGB_ACQ_RESULT_INFO_PEAKS", 2, 0);
  doc_bit("MGB_ACQ_RESULT_INFO_OVERFLOW", 8);
  doc_bit("MGB_ACQ_RESULT_INFO_FINISHED", 16);
  document["MGB_ACQ_PEAK_COUNT"] = 4;
  doc_bits("MGB_ACQ_PEAK_CELL_LAG", 15, 0);
  doc_bits("MGB_ACQ_PEAK_CELL_BIN", 21, 16);

  // Event codes 11 to 16 and the acquisition event layouts
  document["MGB_EVENT_LOOP_MODE"] = 11;
  document["MGB_EVENT_ACQ_RESULT"] = 12;
  document["MGB_EVENT_ACQ_SEARCH_END"] = 13;
  document["MGB_EVENT_CAPTURE_ABORTED"] = 14;
  document["MGB_EVENT_CAPTURE_LATE"] = 15;
  document["MGB_EVENT_CAPTURE_CANCELLED"] = 16;
  doc_record("MGB_EVENT_ACQ_CODE", 4, 0);
  doc_record("MGB_EVENT_ACQ_PEAKS", 10, 8);
  doc_record("MGB_EVENT_ACQ_OVERFLOW", 16, 16);
  doc_record("MGB_EVENT_ACQ_NOISE", 63, 32);
  document["MGB_EVENT_ACQ_PEAK0_BEAT"] = 4;
  doc_record("MGB_EVENT_PEAK_VALUE", 31, 0);
  doc_record("MGB_EVENT_PEAK_LAG", 47, 32);
  doc_record("MGB_EVENT_PEAK_BIN", 53, 48);
  doc_record("MGB_EVENT_SEARCH_CODES", 5, 0);
  doc_record("MGB_EVENT_SEARCH_ABORTED", 8, 8);
  document["MGB_EVENT_SEARCH_CYCLES_BEAT"] = 4;

  // Snapshot dump: ring 3, interrupt bit 3, event 17 and its counts
  document["MGB_RING_SNAPSHOT"] = 3;
  document["MGB_RING_COUNT"] = 4;
  document["MGB_REG_RING(3,MGB_RING_DROPS)"] = 'h0378;
  doc_bit("MGB_IRQ_SNAPSHOT_RING", 3);
  document["MGB_EVENT_SNAPSHOT_DUMPED"] = 17;
  doc_record("MGB_EVENT_DUMP_WRITTEN", 7, 0);
  doc_record("MGB_EVENT_DUMP_NOT_WRITTEN", 15, 8);
  document["MGB_DUMP_RECORDS"] = 128;
  document["MGB_DUMP_WORDS_PER_RECORD"] = 16;

  // Dump beat 7 and measurement beat 6
  document["MGB_DUMP_LOOP_BEAT"] = 7;
  doc_record("MGB_DUMP_PHASE_ERROR", 31, 16);
  doc_record("MGB_DUMP_CODE_ERROR", 47, 32);
  doc_record("MGB_DUMP_FREQ_ERROR", 63, 48);
  document["MGB_MEAS_LOOP_BEAT"] = 6;
  doc_record("MGB_MEAS_CN0", 15, 0);
  doc_record("MGB_MEAS_PLL_LOCK", 16, 16);
  doc_record("MGB_MEAS_CODE_LOCK", 17, 17);
  doc_record("MGB_MEAS_BIT_SYNC", 18, 18);
  doc_record("MGB_MEAS_DATA_BIT", 19, 19);
  doc_record("MGB_MEAS_DATA_BIT_VALID", 20, 20);
  doc_record("MGB_MEAS_FLL_VALID", 21, 21);
  doc_record("MGB_MEAS_BIT_COUNT", 31, 24);
  doc_record("MGB_MEAS_BIT_POSITION", 36, 32);
  doc_record("MGB_MEAS_BIT_EDGE", 44, 40);

  // Profile words
  doc_profile("K1", 0, 15, 0);
  doc_profile("K2", 0, 31, 16);
  doc_profile("K3", 1, 15, 0);
  doc_profile("KF", 1, 31, 16);
  doc_profile("C1", 2, 15, 0);
  doc_profile("C2", 2, 31, 16);
  doc_profile("A_M", 3, 23, 0);
  doc_profile("A_S", 3, 29, 24);
  doc_profile("TAP_SHIFT", 4, 2, 0);
  doc_profile("BIT_PERIOD", 4, 7, 3);
  doc_profile("SYNC_THRESHOLD", 4, 11, 8);
  doc_profile("CN0_WINDOW", 4, 14, 12);
  doc_profile("LOCK_SHIFT", 4, 17, 15);
  doc_profile("LOCK_FRACTION", 4, 23, 18);
  doc_profile("FLL_WIDE", 4, 24, 24);
  doc_profile("FLL_GATE", 4, 25, 25);
  doc_profile("FLL_WINDOW", 4, 28, 26);
  doc_profile("T_OFFSET", 5, 15, 0);
  doc_profile("CN0_THRESHOLD", 5, 23, 16);
  doc_profile("CN0_HYSTERESIS", 5, 27, 24);
  doc_bits("MGB_PROFILE_GAIN_M", 9, 0);
  doc_bits("MGB_PROFILE_GAIN_S", 15, 10);
endfunction
