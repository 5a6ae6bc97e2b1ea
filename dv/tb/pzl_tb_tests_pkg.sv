`timescale 1ns / 1ps

package pzl_tb_tests_pkg;

  import pzl_tb_pkg::*;

  class pzl_test;
    pzl_env env;
    int num_carriers;

    function new(pzl_env environment);
      env = environment;
      num_carriers = environment.num_carriers;
    endfunction

    virtual task body();
    endtask

    task run_stream(string scenario, int extra_cycles = 0);
      env.start(scenario);
      env.wait_cycles(env.source.words.size() + extra_cycles);
    endtask

    task expect_clean_counters(int mask);
      env.expect_read(REG_SLOT_ERRORS, 0);
      for (int c = 0; c < num_carriers; c++)
        if (mask[c]) begin
          env.expect_read(carrier_reg(c, CREG_GAPS), 0);
          env.expect_read(carrier_reg(c, CREG_DROPS), 0);
        end
    endtask

    function int pick_carrier(int index);
      return index % num_carriers;
    endfunction
  endclass

  // every carrier, random ratio and offsets, no backpressure
  class pzl_test_stream extends pzl_test;
    string scenario;

    function new(pzl_env environment, string name);
      super.new(environment);
      scenario = name;
    endfunction

    virtual task body();
      int mask;
      env.source.loop = 1;
      run_stream(scenario);
      mask = env.enabled_mask();
      env.drain();
      env.check_symbol_rate(mask);
      expect_clean_counters(mask);
      if (env.beats_seen == 0) fail("no output beats at all");
    endtask
  endclass

  class pzl_test_all_zero extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int mask;
      env.source.loop = 1;
      run_stream("all_zero");
      mask = env.enabled_mask();
      env.drain();
      env.check_symbol_rate(mask);
      expect_clean_counters(mask);
      if (env.beats_seen == 0) fail("no output beats for all-zero input");
    endtask
  endclass

  class pzl_test_gaps extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    task check_gap_counters();
      for (int c = 0; c < num_carriers; c++) begin
        int count_before;
        int value;
        count_before = env.gaps_seen[c];
        env.wait_cycles(8);
        env.read_value(carrier_reg(c, CREG_GAPS), value);
        if (value < count_before || value > env.gaps_seen[c])
          fail($sformatf("carrier %0d: GAPS %0d, port shows %0d to %0d", c, value, count_before,
                         env.gaps_seen[c]));
      end
    endtask

    virtual task body();
      int mask;
      int status;
      env.source.loop = 1;
      env.start("gaps");
      mask = env.enabled_mask();
      env.source.gap_ppm = 20000;
      for (int burst = 0; burst < 12; burst++) begin
        env.wait_cycles(1500 + env.rng.below(1500));
        env.source.forced_gaps = 1 + env.rng.below(4 * num_carriers);
      end
      env.source.gap_ppm = 0;
      env.wait_cycles(200);
      check_gap_counters();
      env.read_value(REG_IRQ_STATUS, status);
      if (!status[IRQ_GAP]) fail("IRQ_STATUS.GAP not set after gaps");
      env.drain();
      env.check_symbol_rate(mask);
      if (env.source.inserted_gaps == 0) fail("no gaps were inserted");
    endtask
  endclass

  class pzl_test_backpressure extends pzl_test;
    string scenario;
    int cycles;

    function new(pzl_env environment, string name, int run_cycles);
      super.new(environment);
      scenario = name;
      cycles = run_cycles;
    endfunction

    virtual task body();
      int mask;
      int status;
      int total = 0;
      env.scoreboard.drops_allowed = 1;
      env.source.loop = 1;
      env.sink.ready_percent = 70;
      env.sink.stall_ppm = 2000;
      env.sink.stall_max = 40 * num_carriers;
      env.start(scenario);
      mask = env.enabled_mask();
      env.wait_cycles(cycles > 0 ? cycles : env.source.words.size());
      env.drain();
      env.check_symbol_rate(mask);
      for (int c = 0; c < num_carriers; c++) begin
        int value;
        total += env.scoreboard.dropped[c];
        env.read_value(carrier_reg(c, CREG_DROPS), value);
        if (value != (env.scoreboard.dropped[c] > 65535 ? 65535 : env.scoreboard.dropped[c]))
          fail($sformatf("carrier %0d: DROPS %0d, %0d symbols missing at the sink", c, value,
                         env.scoreboard.dropped[c]));
      end
      env.read_value(REG_IRQ_STATUS, status);
      if (total == 0) fail("backpressure produced no drops");
      else if (!status[IRQ_DROP]) fail("IRQ_STATUS.DROP not set after drops");
    endtask
  endclass

  class pzl_test_seq_wrap extends pzl_test_backpressure;
    function new(pzl_env environment);
      super.new(environment, "wrap", 0);
    endfunction

    virtual task body();
      int wrapped = 0;
      // at 2.2 samples per symbol, 65,536 symbols take 2.2 * 65,536 * N cycles
      cycles = int'(2.2 * 65536.0 * real'(num_carriers)) + 20000;
      super.body();
      foreach (env.scoreboard.wraps[c]) wrapped += env.scoreboard.wraps[c];
      if (wrapped == 0) fail("no carrier wrapped its sequence number");
    endtask
  endclass

  // one carrier bit-identical while every other carrier changes
  class pzl_test_isolation extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = 3;
      bit [63:0] first[$];
      bit [63:0] second[$];
      int common;
      env.scoreboard.record_enable = 1;
      env.source.loop = 1;

      run_stream("isolation_a");
      env.drain(600);
      first = env.scoreboard.recorded[target];
      env.scoreboard.recorded[target].delete();

      run_stream("isolation_b");
      env.drain(600);
      second = env.scoreboard.recorded[target];

      common = first.size() < second.size() ? first.size() : second.size();
      if (common < 100) fail($sformatf("isolation: only %0d beats to compare", common));
      if (first.size() > common + 1 || second.size() > common + 1)
        fail($sformatf("isolation: %0d beats in the first run, %0d in the second", first.size(),
                       second.size()));
      for (int k = 0; k < common; k++)
        if (first[k] != second[k]) begin
          fail($sformatf("isolation: carrier %0d beat %0d is %016h, then %016h", target, k,
                         first[k], second[k]));
          break;
        end
    endtask
  endclass

  class pzl_test_commit_disabled extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = pick_carrier(2);
      int cfg;
      int commit;
      bit [63:0] beat;
      env.scoreboard.record_enable = 1;
      env.source.loop = 1;
      env.reset();
      env.source.load({env.stim_path("random_qpsk"), ".bin"});
      env.configure("random_qpsk", 0);
      cfg = env.shadow_cfg[target];
      env.write_ok(carrier_reg(target, CREG_CFG), cfg & ~1);
      env.write_ok(REG_COMMIT, (1 << num_carriers) - 1);
      env.wait_commit_clear((1 << num_carriers) - 1, 64 + env.load_lag());
      env.source.running = 1;
      env.wait_cycles(3000);
      if (env.scoreboard.matched[target] != 0) fail("disabled carrier produced beats");

      // commit to the disabled carrier, which stays disabled
      // The direct apply is in t + 2, so COMMIT reads pending up to t + 2 + 2N and clear from
      // t + 3 + 2N. The model checks every read of COMMIT in its cycle.
      env.write_ok(carrier_reg(target, CREG_TLOOP), 'h0C80_0A80);
      env.write_ok(REG_COMMIT, 1 << target);
      env.read_value(REG_COMMIT, commit);
      if (!commit[target]) fail("COMMIT clear two cycles after the commit write");
      env.read_value(REG_COMMIT, commit);
      if (!commit[target]) fail("COMMIT clear inside the load window of the direct apply");
      env.wait_commit_clear(1 << target, env.load_lag());
      env.wait_cycles(1000);
      if (env.scoreboard.matched[target] != 0) fail("carrier produced beats while disabled");

      // then enable
      env.write_ok(carrier_reg(target, CREG_CFG), cfg | 1);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, 16 + env.load_lag());
      env.samples_processed[target] = 0;
      env.wait_cycles(4000);
      env.drain();
      env.check_symbol_rate(1 << target);
      if (env.scoreboard.recorded[target].size() == 0) fail("enabled carrier produced nothing");
      else begin
        beat = env.scoreboard.recorded[target][0];
        if (beat[47:32] != 0 || beat[48])
          fail($sformatf("first beat after enable has SEQ %0d DROP %0d", beat[47:32], beat[48]));
      end
    endtask
  endclass

  class pzl_test_disable_reenable extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = pick_carrier(1);
      int cfg;
      int status;
      int count_before;
      int last_seq;
      bit [63:0] beat;
      env.scoreboard.record_enable = 1;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(5000);
      cfg = env.shadow_cfg[target];

      env.write_ok(carrier_reg(target, CREG_CFG), cfg & ~1);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, env.marked_commit_limit() + DRAIN_CYCLES);
      env.wait_cycles(400);
      env.read_value(carrier_reg(target, CREG_CSTATUS), status);
      if (status[2]) fail("CSTATUS.ENABLED still set after disable");
      count_before = env.scoreboard.recorded[target].size();
      if (count_before == 0) fail("no beats count_before the disable");
      else last_seq = int'(env.scoreboard.recorded[target][count_before-1][47:32]);
      env.wait_cycles(2000);
      if (env.scoreboard.recorded[target].size() != count_before)
        fail("beats of a disabled carrier");

      env.write_ok(carrier_reg(target, CREG_CFG), cfg | 1);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, 16 + env.load_lag());
      env.wait_cycles(4000);
      env.drain();
      if (env.scoreboard.recorded[target].size() <= count_before)
        fail("no beats after enable");
      else begin
        beat = env.scoreboard.recorded[target][count_before];
        if (int'(beat[47:32]) != (last_seq + 1) % 65536 || beat[48])
          fail($sformatf("SEQ %0d DROP %0d after re-enable, last SEQ count_before was %0d",
                         beat[47:32], beat[48], last_seq));
      end
    endtask
  endclass

  class pzl_test_pending_write extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = pick_carrier(0);
      int commit;
      int step;
      int set;
      int word;
      bit error;
      bit [7:0] used_sets = 0;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(4000);
      step = env.shadow_step[target];
      set = (env.shadow_cfg[target] >> 5) & 7;

      env.write_ok(carrier_reg(target, CREG_STEP), step + 1024);
      env.write_ok(REG_COMMIT, 1 << target);
      env.read_value(REG_COMMIT, commit);
      if (!commit[target]) fail("COMMIT does not read pending right after a marked commit");
      else begin
        env.write_refused(carrier_reg(target, CREG_STEP), step);
        env.write_refused(carrier_reg(target, CREG_CFG), env.shadow_cfg[target]);
        env.write_refused(carrier_reg(target, CREG_TLOOP), 'h0C80_0A80);
        env.write_ok(REG_COMMIT, 1 << target);
      end
      env.read_value(COEF_BASE + COEF_SET_STRIDE * set, word);
      env.write_refused(COEF_BASE + COEF_SET_STRIDE * set, word);
      env.wait_commit_clear(1 << target, env.marked_commit_limit());
      env.write_ok(carrier_reg(target, CREG_STEP), step);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, env.marked_commit_limit());

      // a set that no carrier selects can be written
      for (int c = 0; c < num_carriers; c++) used_sets[(env.shadow_cfg[c] >> 5) & 7] = 1;
      for (int s = 0; s < 8; s++)
        if (!used_sets[s]) begin
          env.read_value(COEF_BASE + COEF_SET_STRIDE * s + 4, word);
          env.write_ok(COEF_BASE + COEF_SET_STRIDE * s + 4, word);
          break;
        end
      env.wait_cycles(3000);
      env.drain();
    endtask
  endclass

  // an uncommitted shadow set keeps the running set protected
  class pzl_test_shadow_set extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    function int with_set(int cfg, int set);
      return (cfg & ~('h7 << 5)) | (set << 5);
    endfunction

    virtual task body();
      int target = 4;
      int running_set = 2;
      int shadow_set = 5;
      int running_word = COEF_BASE + COEF_SET_STRIDE * running_set + 4 * 20;
      int shadow_word = COEF_BASE + COEF_SET_STRIDE * shadow_set + 4 * 20;
      int cfg;
      int word;

      // the target alone is enabled, so no other carrier protects a set
      env.reset();
      env.source.load({env.stim_path("random_qpsk"), ".bin"});
      env.source.loop = 1;
      env.configure("random_qpsk", 0);
      for (int c = 0; c < num_carriers; c++)
        if (c != target) env.write_ok(carrier_reg(c, CREG_CFG), env.shadow_cfg[c] & ~1);
      cfg = with_set(env.shadow_cfg[target], running_set) | 1;
      env.write_ok(carrier_reg(target, CREG_CFG), cfg);
      env.write_ok(REG_COMMIT, (1 << num_carriers) - 1);
      env.wait_commit_clear((1 << num_carriers) - 1, 64 + env.load_lag());
      env.source.running = 1;
      env.wait_cycles(3000);
      if (env.scoreboard.matched[target] == 0) fail("no beat of the target carrier");

      // set 5 is free until the shadow selects it
      env.read_value(shadow_word, word);
      env.write_ok(shadow_word, word);
      env.write_ok(carrier_reg(target, CREG_CFG), with_set(cfg, shadow_set));
      env.expect_read(REG_COMMIT, 0);

      // both the running and the shadow set are refused
      env.read_value(running_word, word);
      env.write_refused(running_word, word ^ 'h40);
      env.expect_read(running_word, word);
      env.read_value(shadow_word, word);
      env.write_refused(shadow_word, word ^ 'h40);
      env.expect_read(shadow_word, word);

      env.wait_cycles(3000);
      env.drain();
    endtask
  endclass

  // loop gains, gains and ring ratios at the ends of their fields, every beat against the model
  class pzl_test_limits extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    task commit_all(int mask);
      env.write_ok(REG_COMMIT, mask);
      env.wait_commit_clear(mask, env.marked_commit_limit());
    endtask

    virtual task body();
      int all = (1 << num_carriers) - 1;
      int apsk = 0;
      int drops;
      int rings[4] = '{'h001, 'h002, 'h003, 'h7FF};
      env.scoreboard.drops_allowed = 1;
      env.source.loop = 1;
      env.start("random_mixed");
      env.wait_cycles(3000);
      for (int c = 0; c < num_carriers; c++)
        if (((env.shadow_cfg[c] >> 1) & 3) == 3) apsk |= 1 << c;
      if (apsk == 0) fail("no 16-APSK carrier in random_mixed");

      // largest loop gains and no magnitude clamp
      env.write_ok(REG_RHO_MIN, 0);
      for (int c = 0; c < num_carriers; c++)
        env.write_ok(carrier_reg(c, CREG_TLOOP), 'h00FF_00FF);
      commit_all(all);
      env.wait_cycles(4000);

      // gain driven up, then down
      env.write_ok(REG_AGC, 'h000F_1FFF);
      env.wait_cycles(4000);
      env.write_ok(REG_AGC, 'h000F_0001);
      env.wait_cycles(4000);

      // ring ratios at both ends of the field
      foreach (rings[k]) begin
        for (int c = 0; c < num_carriers; c++)
          if (apsk[c]) env.write_ok(carrier_reg(c, CREG_RING), rings[k]);
        commit_all(apsk);
        env.wait_cycles(1500);
      end

      // drop counters cleared while the sink stalls
      env.sink.ready_percent = 0;
      for (int k = 0; k < 20; k++) begin
        env.wait_cycles(20 * num_carriers);
        for (int c = 0; c < num_carriers; c++) env.write_ok(carrier_reg(c, CREG_DROPS), 0);
      end
      env.sink.ready_percent = 100;
      for (int c = 0; c < num_carriers; c++) begin
        env.read_value(carrier_reg(c, CREG_DROPS), drops);
        if (drops > 64) fail($sformatf("carrier %0d: DROPS %0d soon after a clear", c, drops));
      end
      env.drain();
      if (env.scoreboard.dropped.sum() == 0) fail("the stalled sink caused no drop");
    endtask
  endclass

  // gap and slot-error counters held at their saturation value
  class pzl_test_counter_limits extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int mask;
      int value;
      env.source.loop = 1;
      env.start("random_qpsk");
      mask = env.enabled_mask();
      env.wait_cycles(2000);

      env.source.gap_ppm = 1000000;
      env.wait_cycles(66000 * num_carriers);
      env.source.gap_ppm = 0;
      for (int c = 0; c < num_carriers; c++)
        if (mask[c]) begin
          if (env.gaps_seen[c] < 65535) fail($sformatf("carrier %0d: only %0d gaps", c, env.gaps_seen[c]));
          env.expect_read(carrier_reg(c, CREG_GAPS), 65535);
        end

      env.source.slot_error_ppm = 1000000;
      env.wait_cycles(66000);
      env.source.slot_error_ppm = 0;
      if (env.slot_errors_seen < 65535) fail($sformatf("only %0d slot errors", env.slot_errors_seen));
      env.expect_read(REG_SLOT_ERRORS, 65535);
      env.write_ok(REG_CTRL, 1);
      env.wait_cycles(3000);
      env.drain();
    endtask
  endclass

  class pzl_test_reconfig extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = num_carriers / 2 + 1;
      int step;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(5000);
      step = env.shadow_step[target];
      env.write_ok(carrier_reg(target, CREG_STEP), step + (step >>> 11));
      env.write_ok(carrier_reg(target, CREG_TLOOP), 'h0B80_0980);
      env.write_ok(carrier_reg(target, CREG_CLOOP), 'h0980_0580);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, env.marked_commit_limit());
      env.wait_cycles(5000);
      env.write_ok(carrier_reg(target, CREG_STEP), step);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, env.marked_commit_limit());
      env.wait_cycles(3000);
      env.drain();
    endtask
  endclass

  class pzl_test_resync extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int value;
      int status;
      int polls = 0;
      int errors_count_before;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(3000);

      // one slot error
      env.source.forced_slot_errors = 1;
      env.wait_cycles(50);
      env.read_value(REG_SLOT_ERRORS, value);
      if (value != env.slot_errors_seen || value == 0)
        fail($sformatf("SLOT_ERRORS %0d, port shows %0d", value, env.slot_errors_seen));
      env.read_value(REG_IRQ_STATUS, status);
      if (!status[IRQ_SLOT_ERROR]) fail("IRQ_STATUS.SLOT_ERROR not set");
      env.write_ok(REG_IRQ_STATUS, 1 << IRQ_SLOT_ERROR);
      env.write_ok(REG_SLOT_ERRORS, 0);

      // slip the stream, then resync
      env.source.position += 3;
      env.wait_cycles(400);
      if (env.slot_errors_seen < 100) fail("stream slip caused no slot errors");
      env.write_ok(REG_CTRL, 1);
      env.read_value(REG_STATUS, status);
      if (!status[1]) fail("STATUS.RESYNC not set after the resync write");
      forever begin
        env.read_value(REG_STATUS, status);
        if (status[0] && !status[1]) break;
        polls++;
        if (polls > num_carriers + 16) begin
          fail($sformatf("STATUS %08h long after resync", status));
          break;
        end
      end
      errors_count_before = env.slot_errors_seen;
      env.wait_cycles(3000);
      if (env.slot_errors_seen != errors_count_before) fail("slot errors after resync");
      env.drain();
    endtask
  endclass

  // resync with the source idle, and a commit to a running carrier while the pipeline is empty
  class pzl_test_resync_idle extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = num_carriers / 2;
      int status;
      int step;
      int polls = 0;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(3000);

      // stop the source mid-symbol, then resync
      env.source.running = 0;
      env.write_ok(REG_CTRL, 1);
      env.read_value(REG_STATUS, status);
      if (!status[1]) fail("STATUS.RESYNC not set after the resync write");

      // the commit can only apply once the pipeline is empty
      step = env.shadow_step[target];
      env.write_ok(carrier_reg(target, CREG_STEP), step + (step >>> 12));
      env.write_ok(carrier_reg(target, CREG_TLOOP), 'h0B80_0980);
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, DRAIN_CYCLES + 64 + env.load_lag());

      // corrections still in flight return while the counter is stopped
      env.wait_cycles(300);
      env.read_value(REG_STATUS, status);
      if (status[0] || !status[1]) fail($sformatf("STATUS %08h while the source is idle", status));

      env.source.running = 1;
      forever begin
        env.read_value(REG_STATUS, status);
        if (status[0] && !status[1]) break;
        polls++;
        if (polls > num_carriers + 16) begin
          fail($sformatf("STATUS %08h long after the source resumed", status));
          break;
        end
      end
      env.wait_cycles(4000);
      env.drain();
    endtask
  endclass

  // commits placed at given cycles against the sample grid of one carrier
  class pzl_test_commit_timing extends pzl_test;
    longint sample_period;
    longint load_window;
    longint mark_lead = 16;
    longint k_a;

    function new(pzl_env environment);
      super.new(environment);
      sample_period = longint'(num_carriers);
      load_window = longint'(environment.load_lag());
      k_a = mark_lead / sample_period + 1;
    endfunction

    task wait_until(longint cycle);
      while (now < cycle) env.wait_cycles(1);
    endtask

    // the access completes in the given cycle
    task write_at(longint cycle, int addr, int data);
      if (now > cycle - 2)
        fail($sformatf("write %04h planned for cycle %0d too late", addr, cycle));
      wait_until(cycle - 2);
      env.write_ok(addr, data);
      if (env.last_apb_complete != cycle)
        fail($sformatf("write %04h completed in cycle %0d, planned for %0d", addr,
                       env.last_apb_complete, cycle));
    endtask

    task read_commit_at(longint cycle, output int value);
      if (now > cycle - 2) fail($sformatf("COMMIT read planned for cycle %0d too late", cycle));
      wait_until(cycle - 2);
      env.read_value(REG_COMMIT, value);
      if (env.last_apb_complete != cycle)
        fail($sformatf("COMMIT read completed in cycle %0d, planned for %0d",
                       env.last_apb_complete, cycle));
    endtask

    // first sample of the carrier accepted in the given cycle or later
    task next_sample(int carrier, longint from, output longint cycle);
      while (!(now >= from && env.aligned && env.resync_stop == 0 &&
               env.slot_counter == carrier))
        env.wait_cycles(1);
      cycle = now;
    endtask

    // an idle carrier is applied directly in t + 2 and takes its first sample from t + 3
    task enable(int carrier, output longint first);
      env.write_ok(carrier_reg(carrier, CREG_CFG), env.shadow_cfg[carrier] | 1);
      env.write_ok(REG_COMMIT, 1 << carrier);
      next_sample(carrier, env.last_apb_complete + 3, first);
      env.wait_commit_clear(1 << carrier, env.load_lag() + 8);
    endtask

    // last cycle pending of a disable whose marked sample is accepted in the given cycle
    function longint disable_end(longint marked);
      return marked + k_a * sample_period + longint'(DRAIN_CYCLES) + load_window;
    endfunction
  endclass

  // direct applies of carrier 0 and of another carrier a few cycles apart, without input
  class pzl_test_direct_apply_spacing extends pzl_test_commit_timing;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    // each commit reads pending up to u + 2N, with its direct apply u two cycles after it
    task pair(int early, int late, longint spacing, int step);
      longint first;
      int value;
      env.write_ok(carrier_reg(early, CREG_STEP), step);
      env.write_ok(carrier_reg(late, CREG_STEP), step);
      env.write_ok(REG_COMMIT, 1 << early);
      first = env.last_apb_complete;
      write_at(first + spacing, REG_COMMIT, 1 << late);
      read_commit_at(first + 3 + load_window, value);
      if (value[early] || !value[late])
        fail($sformatf("COMMIT %08h after the window of carrier %0d, carrier %0d %0d cycles later",
                       value, early, late, spacing));
      read_commit_at(first + spacing + 3 + load_window, value);
      if (value != 0)
        fail($sformatf("COMMIT %08h after the window of carrier %0d", value, late));
    endtask

    virtual task body();
      env.reset();
      for (longint spacing = 2; spacing <= load_window; spacing++) begin
        int other = 1 + int'(spacing - 2) % (num_carriers - 1);
        pair(0, other, spacing, spacing % 2 == 1 ? 'h8000_0000 : 'h4666_6666);
        pair(other, 0, spacing, spacing % 2 == 1 ? 'h4666_6666 : 'h8000_0000);
      end
      env.wait_cycles(20);
    endtask
  endclass

  // disable of a noise-only carrier at the top of the Kp range, committed right after the
  // on-time sample that starts the first gap of six or more samples
  class pzl_test_disable_long_period extends pzl_test_commit_timing;
    int target = 0;
    longint learn_cycles;

    function new(pzl_env environment);
      super.new(environment);
      learn_cycles = 2400 * sample_period;
    endfunction

    // every run starts from reset and sees the same samples, and the beat of the first on-time
    // sample (the third of the carrier) gives the latency from acceptance to beat
    task play(longint stop, bit at_gap, output longint first, ref longint ontime[$]);
      int beats;
      longint latency;
      env.start("commit_timing");
      next_sample(target, now, first);
      env.write_ok(carrier_reg(target, CREG_CFG), env.shadow_cfg[target] & ~1);
      beats = env.scoreboard.matched[target];
      ontime.delete();
      while (now < first + stop) begin
        env.wait_cycles(1);
        if (env.scoreboard.matched[target] == beats) continue;
        beats = env.scoreboard.matched[target];
        if (ontime.size() == 0) latency = now - first - 2 * sample_period;
        ontime.push_back(now - latency - first);
        if (ontime[$] % sample_period != 0)
          fail($sformatf("beat in cycle %0d is off the sample grid of carrier %0d", now, target));
        if (at_gap && ontime.size() > 1 && ontime[$] - ontime[$-1] >= 6 * sample_period) break;
      end
    endtask

    virtual task body();
      longint learned[$];
      longint replayed[$];
      longint first;
      longint t;
      longint gap_start;
      longint gap_end;
      int value;
      env.source.loop = 1;

      // find the first gap of six samples or more
      play(learn_cycles, 1, first, learned);
      if (learned.size() < 2 || learned[$] - learned[$-1] < 6 * sample_period) begin
        fail($sformatf("no gap of six samples between on-time samples in %0d cycles",
                       learn_cycles));
        return;
      end
      gap_start = learned[$-1];
      gap_end = learned[$];

      // the window opens in the cycle after the on-time sample
      play(gap_start + mark_lead - 2, 0, first, replayed);
      foreach (replayed[k])
        if (k >= learned.size() || replayed[k] != learned[k])
          fail($sformatf("replay differs at on-time sample %0d", k));
      t = first + gap_start + mark_lead;
      write_at(t, REG_COMMIT, 1 << target);
      note($sformatf("disable in cycle %0d, on-time samples %0d apart, marked %0d cycles after %0d",
                     t, (gap_end - gap_start) / sample_period, gap_end - gap_start - 1,
                     t + 1 - mark_lead));
      read_commit_at(disable_end(first + gap_end), value);
      if (!value[target])
        fail($sformatf("COMMIT clear in cycle %0d, before the marked sample %0d cycles after t",
                       env.last_apb_complete, first + gap_end - t));
      env.wait_commit_clear(1 << target, 8);
      env.drain();
    endtask
  endclass

  // marked disable of a zero-input carrier at STEP 2.0, whose on-time samples are 4N cycles
  // apart, committed in the cycle that puts its marked sample last
  class pzl_test_resync_commit extends pzl_test_commit_timing;
    int target;
    bit stop_first;

    function new(pzl_env environment, bit resync_first);
      super.new(environment);
      target = pick_carrier(22);
      stop_first = resync_first;
    endfunction

    // resyncs that realign at once, each written two cycles after the previous realignment
    task resync_from(longint cycle, longint count);
      for (longint k = 0; k < count; k++) write_at(cycle + k * (sample_period + 3), REG_CTRL, 1);
    endtask

    task trial(longint stops);
      longint first;
      longint ontime;
      longint t;
      longint last;
      longint delay = sample_period > 16 ? 14 : sample_period - 2;
      int value;
      enable(target, first);
      ontime = first + 2 * sample_period;
      while (ontime + mark_lead - delay < now + 6) ontime += 4 * sample_period;
      env.write_ok(carrier_reg(target, CREG_CFG), env.shadow_cfg[target] & ~1);
      t = ontime + mark_lead;
      if (stop_first) begin
        write_at(t - delay, REG_CTRL, 1);
        write_at(t, REG_COMMIT, 1 << target);
        resync_from(t - delay + sample_period + 3, stops - 1);
      end else begin
        write_at(t, REG_COMMIT, 1 << target);
        resync_from(t + 29, stops);
      end

      note($sformatf("disable of carrier %0d in cycle %0d with %0d resyncs", target, t, stops));

      // every stop delays the marked sample or the one that disables the ingress by N
      last = disable_end(ontime + (4 + stops) * sample_period);
      read_commit_at(last, value);
      if (!value[target])
        fail($sformatf("COMMIT clear in cycle %0d, %0d cycles after t with %0d stops", last,
                       last - t, stops));
      env.wait_commit_clear(1 << target, 8);
    endtask

    virtual task body();
      env.source.loop = 1;
      env.start("commit_timing");
      trial(1);
      trial(4);
      env.drain();
    endtask
  endclass

  class pzl_test_reset_mid extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int data;
      bit error;
      int status;
      env.source.loop = 1;
      env.start("random_qpsk");
      env.wait_cycles(4000);

      // assert between edges with an apb read in its access phase
      fork
        env.read(REG_ID, data, error);
        begin
          #0.5 env.vif.rst_n = 1'b0;
          env.wait_cycles(5);
          env.vif.rst_n <= 1'b1;
        end
      join
      env.wait_cycles(2);
      if (error || data != ID_VALUE) fail($sformatf("read across reset: %08h PSLVERR %0d", data,
                                                    error));
      if (env.last_apb_complete != env.first_post_reset)
        fail($sformatf("read across reset completed in cycle %0d, first cycle after reset %0d",
                       env.last_apb_complete, env.first_post_reset));

      env.read_value(REG_STATUS, status);
      if (!status[0]) fail("not aligned by the sample after reset");
      env.expect_read(REG_COMMIT, 0);
      env.expect_read(REG_IRQ_STATUS, 0);
      env.expect_read(REG_SLOT_ERRORS, 0);
      for (int c = 0; c < num_carriers; c++) begin
        env.expect_read(carrier_reg(c, CREG_CFG), CFG_RESET);
        env.expect_read(carrier_reg(c, CREG_STEP), 'h8000_0000);
        env.expect_read(carrier_reg(c, CREG_GAPS), 0);
        env.expect_read(carrier_reg(c, CREG_DROPS), 0);
      end

      env.configure("random_qpsk");
      env.wait_commit_clear((1 << num_carriers) - 1, 64 + env.load_lag());
      env.wait_cycles(5000);
      env.drain();
    endtask
  endclass

  class pzl_test_apb_rules extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    task expect_unmapped(int addr);
      int data;
      bit error;
      env.read(addr, data, error);
      if (!error || data != 0)
        fail($sformatf("read of unmapped %04h: %08h PSLVERR %0d", addr, data, error));
      env.write_refused(addr, 'h1234_5678);
    endtask

    task expect_mask(int addr, int mask, int restore);
      env.write_ok(addr, -1);
      env.expect_read(addr, mask);
      env.write_ok(addr, 0);
      env.expect_read(addr, 0);
      env.write_ok(addr, restore);
    endtask

    virtual task body();
      int data;
      int value;
      int reads;
      bit error;
      env.reset();
      env.expect_read(REG_ID, ID_VALUE);
      env.expect_read(REG_BUILD, num_carriers);
      if (env.apb.last_wait != 0) fail("read with wait states");

      // unmapped
      expect_unmapped('h038);
      expect_unmapped('h0FC);
      expect_unmapped(carrier_reg(0, 'h1C));
      expect_unmapped(carrier_reg(0, 'h38));
      expect_unmapped(carrier_reg(num_carriers - 1, 'h3C));
      if (CARRIER_BASE + CARRIER_STRIDE * num_carriers < COEF_BASE)
        expect_unmapped(carrier_reg(num_carriers, CREG_CFG));
      expect_unmapped(COEF_BASE + 4 * 21);
      expect_unmapped(COEF_BASE + COEF_SET_STRIDE * 7 + 4 * 31);
      expect_unmapped(COEF_BASE + COEF_SET_STRIDE * 8);
      expect_unmapped('h2000);
      expect_unmapped('hFFFC);

      // strobes
      for (int strb = 0; strb < 15; strb++)
        env.write_refused(carrier_reg(0, CREG_CFG), 'h0000_0023, 4'(strb));
      env.expect_read(carrier_reg(0, CREG_CFG), CFG_RESET);

      // read-only
      env.write_refused(REG_ID, 0);
      env.write_refused(REG_BUILD, 0);
      env.write_refused(REG_STATUS, 3);
      env.write_refused(carrier_reg(1, CREG_CSTATUS), 0);
      env.write_refused(carrier_reg(1, CREG_ESN0), 0);
      env.write_refused(carrier_reg(1, CREG_FREQ), 0);
      env.write_refused(carrier_reg(1, CREG_AGC_GAIN), 0);
      env.expect_read(REG_ID, ID_VALUE);

      // reserved bits
      expect_mask(REG_IRQ_ENABLE, 'h1F, 0);
      expect_mask(REG_AGC, 'h001F_1FFF, 'h0004_0400);
      expect_mask(REG_TLOCK, 'h000F_FFFF, 'h0008_2040);
      expect_mask(REG_CLOCK, 'h000F_FFFF, 'h0008_4060);
      expect_mask(REG_EST, 'h00FF_FFFF, 'h0010_0A08);
      env.read_value(REG_LLR_SCALE, data);
      expect_mask(REG_LLR_SCALE, 'h0000_FFFF, data);
      env.read_value(REG_RHO_MIN, data);
      expect_mask(REG_RHO_MIN, 'h0000_FFFF, data);
      expect_mask(carrier_reg(1, CREG_CFG), 'hFF, CFG_RESET);
      expect_mask(carrier_reg(1, CREG_STEP), -1, 'h8000_0000);
      expect_mask(carrier_reg(1, CREG_TLOOP), 'h9FFF_1FFF, 'h0C80_0A80);
      expect_mask(carrier_reg(1, CREG_TPULL), 'h00FF_FFFF, 'h0041_8937);
      expect_mask(carrier_reg(1, CREG_CLOOP), 'h1FFF_1FFF, 'h0A80_0680);
      expect_mask(carrier_reg(1, CREG_CACQ), 'h00FF_1FFF, 'h0088_0A80);
      env.expect_read(REG_CTRL, 0);

      // coefficient words
      env.read_value(COEF_BASE + COEF_SET_STRIDE * 7 + 4 * 20, data);
      env.write_ok(COEF_BASE + COEF_SET_STRIDE * 7 + 4 * 20, 'h8001);
      env.expect_read(COEF_BASE + COEF_SET_STRIDE * 7 + 4 * 20, 'hFFFF_8001);
      env.write_ok(COEF_BASE + COEF_SET_STRIDE * 7 + 4 * 20, data);

      // counters and interrupt against a steady gap on carrier 0
      env.source.load({env.stim_path("random_qpsk"), ".bin"});
      env.source.loop = 1;
      env.configure("random_qpsk", 0);
      for (int c = 1; c < num_carriers; c++)
        env.write_ok(carrier_reg(c, CREG_CFG), env.shadow_cfg[c] & ~1);
      env.write_ok(REG_COMMIT, (1 << num_carriers) - 1);
      env.wait_commit_clear((1 << num_carriers) - 1, 64 + env.load_lag());
      env.source.running = 1;
      env.wait_cycles(200);
      env.source.gap_ppm = 1000000;
      env.wait_cycles(20 * num_carriers);
      env.read_value(carrier_reg(0, CREG_GAPS), value);
      if (value < 15) fail($sformatf("GAPS %0d after 20 gap slots", value));
      env.write_ok(REG_IRQ_ENABLE, 1 << IRQ_GAP);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b1) fail("irq low with GAP pending and enabled");
      env.write_ok(REG_IRQ_ENABLE, 0);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b0) fail("irq high with every source disabled");

      for (int phase = 0; phase < num_carriers + 2; phase++) begin
        longint cleared;
        env.wait_cycles(phase);
        env.write_ok(carrier_reg(0, CREG_GAPS), 0);
        cleared = env.last_apb_complete;
        env.read_value(carrier_reg(0, CREG_GAPS), value);
        reads = int'(env.last_apb_complete - cleared) / num_carriers + 2;
        if (value > reads)
          fail($sformatf("GAPS %0d right after a clear", value));
      end
      env.write_ok(REG_IRQ_STATUS, 'h1F);
      env.source.gap_ppm = 0;
      env.wait_cycles(200);
      env.read(REG_IRQ_STATUS, data, error);
      env.drain(400);

      // ring ratio write stalls, last because a bound checker stops the run on a wrong stall
      env.write_ok(carrier_reg(2, CREG_RING), 'h0000_0290);
      if (env.apb.last_wait != RING_STALL)
        fail($sformatf("RING write waited %0d cycles", env.apb.last_wait));
      env.expect_read(carrier_reg(2, CREG_RING), 'h290);
      env.write_ok(carrier_reg(2, CREG_STEP), 'h4666_6666);
      if (env.apb.last_wait != 0) fail("STEP write with wait states");
      env.wait_cycles(20);
    endtask
  endclass

  // a mu change on one carrier, against a run without it
  class pzl_test_mu_change extends pzl_test;
    string scenario;
    int target;

    function new(pzl_env environment, string name);
      super.new(environment);
      scenario = name;
      target = 2;
    endfunction

    task run_once(bit change, int settle, int after, inout longint elapsed,
                  output bit [63:0] beats[][$]);
      int cfg;
      int mu_code;
      longint begin_cycle;
      env.scoreboard.record_enable = 1;
      foreach (env.scoreboard.recorded[c]) env.scoreboard.recorded[c].delete();
      env.source.loop = 1;
      env.start(scenario);
      env.wait_cycles(settle);
      begin_cycle = now;
      if (change) begin
        cfg = env.shadow_cfg[target];
        mu_code = (cfg >> 3) & 3;
        mu_code = mu_code == 2 ? 1 : 2;
        env.write_ok(carrier_reg(target, CREG_CFG), (cfg & ~('h3 << 3)) | (mu_code << 3));
        env.write_ok(REG_COMMIT, 1 << target);
        env.wait_commit_clear(1 << target, env.marked_commit_limit());
        elapsed = now - begin_cycle;
      end else begin
        env.wait_cycles(int'(elapsed));
      end
      env.wait_cycles(after);
      env.drain(600);
      beats = new[num_carriers];
      foreach (beats[c]) beats[c] = env.scoreboard.recorded[c];
    endtask

    virtual task body();
      bit [63:0] changed[][$];
      bit [63:0] plain[][$];
      int settle = 400 * num_carriers;
      int after = 800 * num_carriers;
      int differ = 0;
      longint elapsed = 0;
      run_once(1, settle, after, elapsed, changed);
      run_once(0, settle, after, elapsed, plain);

      // neighbours bit-identical, the target differs after the change
      for (int c = 0; c < num_carriers; c++) begin
        int common = changed[c].size() < plain[c].size() ? changed[c].size() : plain[c].size();
        if (common < 200) begin
          fail($sformatf("mu change: carrier %0d has only %0d beats to compare", c, common));
          continue;
        end
        if (changed[c].size() > common + 2 || plain[c].size() > common + 2)
          fail($sformatf("mu change: carrier %0d has %0d beats with the change, %0d without", c,
                         changed[c].size(), plain[c].size()));
        for (int k = 0; k < common; k++)
          if (changed[c][k] != plain[c][k]) begin
            if (c != target) begin
              fail($sformatf("mu change: carrier %0d beat %0d is %016h, %016h without the change",
                             c, k, changed[c][k], plain[c][k]));
              break;
            end
            differ++;
          end
      end
      if (differ == 0) fail($sformatf("mu change: carrier %0d beats unchanged", target));
      else note($sformatf("mu change: %0d beats of carrier %0d differ", differ, target));
    endtask
  endclass

  // carrier targets: a scenario from its own stimulus folder, played once
  class pzl_test_carrier extends pzl_test;
    string scenario;

    function new(pzl_env environment);
      super.new(environment);
      if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "random_qpsk";
    endfunction

    // Stop the input with a resync so that no gap sample follows the stream.
    task stop_input();
      env.write_ok(REG_CTRL, 1);
      env.source.running = 0;
      env.wait_cycles(DRAIN_CYCLES + 64);
    endtask

    task resume_input();
      env.source.running = 1;
      env.wait_cycles(4 * num_carriers);
    endtask

    task play();
      env.source.loop = 0;
      env.start(scenario);
      env.wait_cycles(env.source.words.size() - 8);
      stop_input();
    endtask

    virtual task body();
      play();
      env.drain();
      env.check_symbol_rate(env.enabled_mask());
      if (env.beats_seen == 0) fail("no output beats at all");
    endtask
  endclass

  // status readback at given cycles, compared with the model while the pipeline is quiet
  class pzl_test_carrier_readback extends pzl_test_carrier;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      string points;
      int at[$];
      int value = 0;
      int elapsed = 0;
      if (!$value$plusargs("READ_AT=%s", points)) points = "600";
      for (int k = 0; k < points.len(); k++) begin
        if (points[k] == ",") begin
          at.push_back(value);
          value = 0;
        end else value = value * 10 + (points[k] - "0");
      end
      at.push_back(value);

      env.source.loop = 0;
      env.start(scenario);
      foreach (at[p]) begin
        env.wait_cycles(at[p] - elapsed);
        elapsed = at[p];
        stop_input();
        env.strict_status = 1;
        for (int c = 0; c < num_carriers; c++) begin
          int status;
          int esn0;
          int freq;
          int gain;
          env.read_value(carrier_reg(c, CREG_CSTATUS), status);
          env.read_value(carrier_reg(c, CREG_ESN0), esn0);
          env.read_value(carrier_reg(c, CREG_FREQ), freq);
          env.read_value(carrier_reg(c, CREG_AGC_GAIN), gain);
          $display("readback %0d %0d %0d %0d %0d %0d %0d", at[p], c, status, esn0, freq, gain,
                   env.scoreboard.matched[c]);
        end
        env.strict_status = $test$plusargs("STRICT_STATUS");
        resume_input();
      end
      stop_input();
      env.drain();
      if (env.beats_seen == 0) fail("no output beats at all");
    endtask
  endclass

  // one carrier changes modulation while the others run, then the same stream without the change
  class pzl_test_carrier_switch extends pzl_test_carrier;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = 2;
      int switch_at = 20000;
      int cfg = 'h39;
      int ring = 'h2DA;
      bit [63:0] plain[][$];
      int common;
      void'($value$plusargs("SWITCH_CARRIER=%d", target));
      void'($value$plusargs("SWITCH_AT=%d", switch_at));
      void'($value$plusargs("SWITCH_CFG=%h", cfg));
      void'($value$plusargs("SWITCH_RING=%h", ring));
      env.scoreboard.record_enable = 1;

      play();
      env.drain();
      plain = new[num_carriers];
      foreach (plain[c]) begin
        plain[c] = env.scoreboard.recorded[c];
        env.scoreboard.recorded[c].delete();
      end

      // the switched run goes last, so that the beats file ends with it
      env.source.loop = 0;
      env.start(scenario);
      env.wait_cycles(switch_at);
      env.write_ok(carrier_reg(target, CREG_RING), ring);
      env.write_ok(carrier_reg(target, CREG_CFG), cfg | (env.shadow_cfg[target] & 'hE0));
      env.write_ok(REG_COMMIT, 1 << target);
      env.wait_commit_clear(1 << target, env.marked_commit_limit());
      env.wait_cycles(env.source.words.size() - env.source.position - 8);
      stop_input();
      env.drain();

      for (int c = 0; c < num_carriers; c++) begin
        if (c == target) continue;
        common = plain[c].size() < env.scoreboard.recorded[c].size() ?
                 plain[c].size() : env.scoreboard.recorded[c].size();
        if (common < 100) fail($sformatf("carrier %0d: only %0d beats to compare", c, common));
        if (plain[c].size() != env.scoreboard.recorded[c].size())
          fail($sformatf("carrier %0d: %0d beats without the switch, %0d with it", c,
                         plain[c].size(), env.scoreboard.recorded[c].size()));
        for (int k = 0; k < common; k++)
          if (plain[c][k] != env.scoreboard.recorded[c][k]) begin
            fail($sformatf("carrier %0d beat %0d: %016h without the switch, %016h with it", c, k,
                           plain[c][k], env.scoreboard.recorded[c][k]));
            break;
          end
      end
      $display("switch carrier %0d at cycle %0d", target, switch_at);
    endtask
  endclass

  // one carrier stalled from reset for more than 65,536 symbols
  class pzl_test_long_stall extends pzl_test;
    function new(pzl_env environment);
      super.new(environment);
    endfunction

    virtual task body();
      int target = pick_carrier(2);
      int held = FIFO_DEPTH + 3;
      int trimmed = 0;
      int status;
      int total;
      int difference;
      bit [63:0] stalled;
      bit [63:0] beats[$];

      // the sink is never ready from reset on
      env.scoreboard.drops_allowed = 1;
      env.scoreboard.record_enable = 1;
      env.source.loop = 1;
      env.sink.ready_percent = 0;
      env.reset();
      env.source.load({env.stim_path("wrap"), ".bin"});
      env.configure("wrap", 0);
      for (int c = 0; c < num_carriers; c++)
        if (c != target) env.write_ok(carrier_reg(c, CREG_CFG), env.shadow_cfg[c] & ~1);
      env.write_ok(REG_COMMIT, (1 << num_carriers) - 1);
      env.wait_commit_clear((1 << num_carriers) - 1, 64 + env.load_lag());
      env.source.running = 1;

      // Every symbol after the first 19 is dropped, so it is taken out of the scoreboard's queue.
      // Left in, it would be matched by SEQ against a stored symbol 65,536 symbols later.
      while (trimmed + held < 65536 + 400) begin
        env.wait_cycles(1024);
        env.scoreboard.pull_all();
        while (env.scoreboard.expected[target].size() > held) begin
          env.scoreboard.expected[target].delete(held);
          trimmed++;
        end
      end

      // symbols of the last 2,048 cycles stay for the scoreboard to skip
      env.wait_cycles(2048);
      stalled = env.vif.m_tdata;
      if (env.vif.m_tvalid !== 1'b1 || int'(stalled[60:56]) != target || stalled[47:32] != 0 ||
          stalled[48])
        fail($sformatf("stalled beat %016h, valid %b", stalled, env.vif.m_tvalid));
      env.expect_read(carrier_reg(target, CREG_DROPS), 65535);
      env.read_value(REG_IRQ_STATUS, status);
      if (!status[IRQ_DROP]) fail("IRQ_STATUS.DROP not set during the stall");

      env.sink.always_ready();
      env.wait_cycles(4000);
      env.drain();
      env.expect_read(carrier_reg(target, CREG_DROPS), 65535);

      // stored symbols, then one beat with DROP and the SEQ difference modulo 65,536
      beats = env.scoreboard.recorded[target];
      total = trimmed + env.scoreboard.dropped[target];
      if (beats.size() < held + 100) begin
        fail($sformatf("only %0d beats after the stall", beats.size()));
        return;
      end
      if (beats[0] != stalled) fail($sformatf("first beat %016h, stalled %016h", beats[0], stalled));
      for (int k = 0; k < held; k++)
        if (beats[k][47:32] != 16'(k) || beats[k][48])
          fail($sformatf("beat %0d: SEQ %0d DROP %0d", k, beats[k][47:32], beats[k][48]));
      difference = int'(16'(beats[held][47:32] - beats[held-1][47:32]));
      if (!beats[held][48] || difference != (total + 1) % 65536)
        fail($sformatf("beat %0d: SEQ %0d DROP %0d after %0d drops", held, beats[held][47:32],
                       beats[held][48], total));
      if (total <= 65536) fail($sformatf("only %0d drops", total));
      for (int k = held + 1; k < beats.size(); k++)
        if (beats[k][48] || beats[k][47:32] != beats[k-1][47:32] + 16'd1) begin
          fail($sformatf("beat %0d: SEQ %0d DROP %0d after SEQ %0d", k, beats[k][47:32],
                         beats[k][48], beats[k-1][47:32]));
          break;
        end
      note($sformatf("carrier %0d: %0d drops, SEQ %0d to %0d with DROP", target, total,
                     beats[held-1][47:32], beats[held][47:32]));

      env.scoreboard.dropped[target] += trimmed;
      env.check_symbol_rate(1 << target);
    endtask
  endclass

  task automatic run(virtual pzl_tb_if bus, int carriers);
    string name;
    int seed;
    int init_seed;
    int max_cycles;
    pzl_env env;
    pzl_test test;

    if (!$value$plusargs("TEST=%s", name)) name = "random_qpsk";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    env = new(bus, carriers, longint'(seed));

    case (name)
      "random_qpsk", "rand_init": begin
        pzl_test_stream t = new(env, "random_qpsk");
        test = t;
      end
      "random_mixed", "ratio_edges", "nco_drift": begin
        pzl_test_stream t = new(env, name);
        test = t;
      end
      "all_zero": begin
        pzl_test_all_zero t = new(env);
        test = t;
      end
      "gaps": begin
        pzl_test_gaps t = new(env);
        test = t;
      end
      "backpressure": begin
        pzl_test_backpressure t = new(env, "random_mixed", 0);
        test = t;
      end
      "seq_wrap": begin
        pzl_test_seq_wrap t = new(env);
        test = t;
      end
      "isolation": begin
        pzl_test_isolation t = new(env);
        test = t;
      end
      "commit_disabled": begin
        pzl_test_commit_disabled t = new(env);
        test = t;
      end
      "disable_reenable": begin
        pzl_test_disable_reenable t = new(env);
        test = t;
      end
      "pending_write": begin
        pzl_test_pending_write t = new(env);
        test = t;
      end
      "shadow_set": begin
        pzl_test_shadow_set t = new(env);
        test = t;
      end
      "limits": begin
        pzl_test_limits t = new(env);
        test = t;
      end
      "counter_limits": begin
        pzl_test_counter_limits t = new(env);
        test = t;
      end
      "reconfig": begin
        pzl_test_reconfig t = new(env);
        test = t;
      end
      "resync": begin
        pzl_test_resync t = new(env);
        test = t;
      end
      "resync_idle": begin
        pzl_test_resync_idle t = new(env);
        test = t;
      end
      "direct_apply_spacing": begin
        pzl_test_direct_apply_spacing t = new(env);
        test = t;
      end
      "disable_long_period": begin
        pzl_test_disable_long_period t = new(env);
        test = t;
      end
      "resync_after_disable": begin
        pzl_test_resync_commit t = new(env, 0);
        test = t;
      end
      "disable_during_resync": begin
        pzl_test_resync_commit t = new(env, 1);
        test = t;
      end
      "reset_mid": begin
        pzl_test_reset_mid t = new(env);
        test = t;
      end
      "apb_rules": begin
        pzl_test_apb_rules t = new(env);
        test = t;
      end
      "scenario": begin
        string scenario;
        if (!$value$plusargs("SCENARIO=%s", scenario)) $fatal(1, "+SCENARIO= missing");
        begin
          pzl_test_stream t = new(env, scenario);
          test = t;
        end
      end
      "mu_change": begin
        pzl_test_mu_change t = new(env, "timing_mu_mix");
        test = t;
      end
      "carrier_stream": begin
        pzl_test_carrier t = new(env);
        test = t;
      end
      "carrier_readback": begin
        pzl_test_carrier_readback t = new(env);
        test = t;
      end
      "carrier_switch": begin
        pzl_test_carrier_switch t = new(env);
        test = t;
      end
      "long_stall": begin
        pzl_test_long_stall t = new(env);
        test = t;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase

    $display("test %s, seed %0d, %0d carriers", name, seed, carriers);
    if ($value$plusargs("verilator+seed+%d", init_seed))
      $display("random initial state, seed %0d", init_seed);
    @(negedge env.vif.clk);
    fork
      env.clock_loop();
      begin
        env.wait_cycles(max_cycles);
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        env.report();
        $fatal(1, "TEST FAILED: %s", name);
      end
    join_none

    test.body();
    env.report();
    if (errors == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d errors", name, errors);
    end
  endtask

endpackage
