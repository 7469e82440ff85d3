// ============================================================================
// mnd_test_random.svh : random memory-consistency test on every port
// ============================================================================

// Four profiles on a footprint of 24 tags per slice over 32 sets, so each set
// holds more lines than ways: hits, misses, dirty victims, merges into fills
// and bypasses of the no-allocate partition all occur.  Every burst type, size
// and alignment comes from the bulk profile.  Memories and requesters apply
// backpressure on every channel, and the test ends with a read of every line.
task automatic test_random();
  mnd_traffic traffic;
  int count = 600;
  int unsigned merged;
  int unsigned written_back = 0;
  void'($value$plusargs("TXNS=%d", count));
  standard_setup();
  set_memories(10, 80, 80, 10);
  set_requesters(75, 15, 3);
  traffic = make_footprint(32, 24);
  run_mix(traffic, count, 24, 6);
  set_requesters(100, 0, 0);
  readback_sweep();

  merged = model.outcome_count(0, SER_MISS_MERGE) + model.outcome_count(1, SER_MISS_MERGE);
  for (int m = 0; m < NUM_MEM_PORTS; m++) written_back += get_memory(m).writes;
  require(model.outcome_count(0, SER_HIT) + model.outcome_count(1, SER_HIT) != 0,
          "random: no request hit");
  require(model.outcome_count(0, SER_MISS_ALLOC) + model.outcome_count(1, SER_MISS_ALLOC) != 0,
          "random: no request missed with allocation");
  require(merged != 0, "random: no request merged into a fill");
  require(model.outcome_count(0, SER_BYPASS) + model.outcome_count(1, SER_BYPASS) != 0,
          "random: no request bypassed");
  require(written_back != 0, "random: no write reached memory");
endtask
