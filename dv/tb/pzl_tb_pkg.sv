`timescale 1ns / 1ps

package pzl_tb_pkg;

  // model
  import "DPI-C" function chandle pzl_model_create(input int num_carriers);
  import "DPI-C" function void pzl_model_reset(input chandle handle);
  import "DPI-C" function int pzl_model_apb_write(input chandle handle, input int addr,
                                                   input int data, input int strb);
  import "DPI-C" function int pzl_model_apb_read(input chandle handle, input int addr,
                                                  output int data);
  import "DPI-C" function void pzl_model_cycle(input chandle handle, input int tvalid,
                                               input int tdata, input int tuser);
  import "DPI-C" function void pzl_model_flush(input chandle handle);
  import "DPI-C" function int pzl_model_available(input chandle handle, input int carrier);
  import "DPI-C" function int pzl_model_pop(input chandle handle, input int carrier,
                                            output longint beat);

  // register map
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_COMMIT = 'h00C;
  localparam int REG_IRQ_STATUS = 'h010;
  localparam int REG_IRQ_ENABLE = 'h014;
  localparam int REG_SLOT_ERRORS = 'h018;
  localparam int REG_STATUS = 'h01C;
  localparam int REG_AGC = 'h020;
  localparam int REG_LLR_SCALE = 'h024;
  localparam int REG_TLOCK = 'h028;
  localparam int REG_CLOCK = 'h02C;
  localparam int REG_RHO_MIN = 'h030;
  localparam int REG_EST = 'h034;
  localparam int CARRIER_BASE = 'h100;
  localparam int CARRIER_STRIDE = 'h40;
  localparam int CREG_CFG = 'h00;
  localparam int CREG_STEP = 'h04;
  localparam int CREG_TLOOP = 'h08;
  localparam int CREG_TPULL = 'h0C;
  localparam int CREG_CLOOP = 'h10;
  localparam int CREG_CACQ = 'h14;
  localparam int CREG_RING = 'h18;
  localparam int CREG_CSTATUS = 'h20;
  localparam int CREG_ESN0 = 'h24;
  localparam int CREG_FREQ = 'h28;
  localparam int CREG_GAPS = 'h2C;
  localparam int CREG_DROPS = 'h30;
  localparam int CREG_AGC_GAIN = 'h34;
  localparam int COEF_BASE = 'h1000;
  localparam int COEF_SET_STRIDE = 'h80;

  localparam int ID_VALUE = 'h505A4C44;
  localparam int CFG_RESET = 'h22;
  localparam int IRQ_SLOT_ERROR = 0;
  localparam int IRQ_DROP = 1;
  localparam int IRQ_GAP = 2;
  localparam int DRAIN_CYCLES = 192;
  localparam int RING_STALL = 24;
  localparam int FIFO_DEPTH = 16;

  int errors;
  int error_prints;
  longint now;

  // every testbench thread steps on this event, after the cycle has been checked
  event cycle_done;

  function automatic void fail(string message);
    errors++;
    if (error_prints < 60) begin
      error_prints++;
      $display("[%0d] ERROR %s", now, message);
    end
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", now, message);
  endfunction

  function automatic int carrier_reg(int carrier, int offset);
    return CARRIER_BASE + CARRIER_STRIDE * carrier + offset;
  endfunction

  // xorshift, so that every stream is fixed by +SEED without randomize()
  class pzl_random;
    bit [63:0] state;

    function new(longint seed);
      state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % 64'(limit));
    endfunction

    function bit chance_ppm(int ppm);
      return below(1000000) < ppm;
    endfunction
  endclass

  class pzl_coverage;
    int modulation;
    int mu;
    int ratio_bin;
    int drop;
    int event_kind;
    int stall_length;

    covergroup beat_cg;
      cp_modulation: coverpoint modulation {
        bins bpsk = {0};
        bins qpsk = {1};
        bins psk8 = {2};
        bins apsk16 = {3};
      }
      cp_mu: coverpoint mu {
        bins plus_one = {0};
        bins zero = {1};
        bins minus_one = {2};
      }
      cp_ratio: coverpoint ratio_bin {
        bins edge_low = {0};
        bins low = {1};
        bins mid = {2};
        bins high = {3};
        bins edge_high = {4};
      }
      cp_drop: coverpoint drop {
        bins none = {0};
        bins dropped = {1};
      }
    endgroup

    covergroup event_cg;
      cp_event: coverpoint event_kind {
        bins gap = {0};
        bins slot_error = {1};
        bins resync = {2};
        bins direct_commit = {3};
        bins marked_commit = {4};
        bins drop = {5};
        bins reset = {6};
        bins pslverr = {7};
        bins seq_wrap = {8};
      }
    endgroup

    covergroup stall_cg;
      cp_stall: coverpoint stall_length {
        bins single = {1};
        bins short_run = {[2:15]};
        bins mid_run = {[16:255]};
        bins long_run = {[256:$]};
      }
    endgroup

    function new();
      beat_cg = new();
      event_cg = new();
      stall_cg = new();
    endfunction

    function void sample_beat(int beat_modulation, int beat_mu, int step, bit beat_drop);
      real ratio;
      modulation = beat_modulation;
      mu = beat_mu == 3 ? 0 : beat_mu;
      ratio = 2.0 * real'(step) / 1073741824.0;
      if (ratio <= 2.21) ratio_bin = 0;
      else if (ratio < 2.8) ratio_bin = 1;
      else if (ratio < 3.4) ratio_bin = 2;
      else if (ratio < 3.99) ratio_bin = 3;
      else ratio_bin = 4;
      drop = int'(beat_drop);
      beat_cg.sample();
    endfunction

    function void sample_event(int kind);
      event_kind = kind;
      event_cg.sample();
    endfunction

    function void sample_stall(int length);
      stall_length = length;
      stall_cg.sample();
    endfunction

    function void report();
      $display("coverage: beats %0.1f%%, events %0.1f%%, stalls %0.1f%%",
               beat_cg.get_inst_coverage(), event_cg.get_inst_coverage(),
               stall_cg.get_inst_coverage());
    endfunction
  endclass

  class pzl_expected;
    bit [63:0] beat;
    longint    cycle;
  endclass

  class pzl_scoreboard;
    chandle model;
    int num_carriers;
    int age_limit;
    bit drops_allowed;
    pzl_coverage coverage;

    pzl_expected expected[][$];
    int matched[];
    int dropped[];
    int wraps[];
    int last_seq[];
    bit seen_any[];
    int model_next_seq[];
    bit record_enable;
    bit [63:0] recorded[][$];
    int trace_carrier = -1;
    int beats_file;

    int active_mu[];
    int active_step[];

    function new(chandle model_handle, int carriers, pzl_coverage cov);
      model = model_handle;
      num_carriers = carriers;
      coverage = cov;
      age_limit = DRAIN_CYCLES + FIFO_DEPTH * carriers + 64;
      expected = new[carriers];
      matched = new[carriers];
      dropped = new[carriers];
      wraps = new[carriers];
      last_seq = new[carriers];
      seen_any = new[carriers];
      model_next_seq = new[carriers];
      recorded = new[carriers];
      active_mu = new[carriers];
      active_step = new[carriers];
      foreach (active_step[c]) active_step[c] = 'h8000_0000;
    endfunction

    function void clear();
      foreach (expected[c]) begin
        expected[c].delete();
        matched[c] = 0;
        dropped[c] = 0;
        seen_any[c] = 0;
        model_next_seq[c] = 0;
      end
    endfunction

    function void pull(int carrier);
      longint beat;
      while (pzl_model_available(model, carrier) > 0) begin
        pzl_expected entry = new();
        void'(pzl_model_pop(model, carrier, beat));
        entry.beat = beat;
        entry.cycle = now;
        if (int'(entry.beat[47:32]) != model_next_seq[carrier])
          fail($sformatf("model: carrier %0d symbol SEQ %0d, expected %0d", carrier,
                         entry.beat[47:32], model_next_seq[carrier]));
        model_next_seq[carrier] = (int'(entry.beat[47:32]) + 1) % 65536;
        expected[carrier].push_back(entry);
      end
    endfunction

    // a flush publishes beats that a later access can still change, so only the end check uses it
    function void pull_all(bit flush = 0);
      if (flush) pzl_model_flush(model);
      for (int c = 0; c < num_carriers; c++) pull(c);
    endfunction

    function void check_beat(bit [63:0] beat);
      int carrier = int'(beat[60:56]);
      int seq = int'(beat[47:32]);
      bit drop = beat[48];
      int skipped = 0;
      pzl_expected entry;
      bit [63:0] want;

      if (carrier >= num_carriers) begin
        fail($sformatf("beat %016h names carrier %0d", beat, carrier));
        return;
      end
      if (beat[55:49] != 0 || beat[63:61] != 0)
        fail($sformatf("carrier %0d SEQ %0d: reserved bits set in %016h", carrier, seq, beat));

      forever begin
        if (expected[carrier].size() == 0) pull_all();
        if (expected[carrier].size() == 0) begin
          fail($sformatf("carrier %0d SEQ %0d: no model symbol left, beat %016h", carrier, seq,
                         beat));
          return;
        end
        entry = expected[carrier].pop_front();
        if (int'(entry.beat[47:32]) == seq) break;
        skipped++;
      end

      if (skipped > 0 && !drops_allowed)
        fail($sformatf("carrier %0d SEQ %0d: %0d symbols missing without backpressure", carrier,
                       seq, skipped));
      if (drop != (skipped > 0))
        fail($sformatf("carrier %0d SEQ %0d: DROP %0d after %0d dropped symbols", carrier, seq,
                       drop, skipped));

      want = entry.beat;
      want[48] = skipped > 0;
      if (beat != want)
        fail($sformatf("carrier %0d SEQ %0d: expected %016h seen %016h (LLR %06h/%06h HARD %h/%h)",
                       carrier, seq, want, beat, want[23:0], beat[23:0], want[27:24],
                       beat[27:24]));

      if (seen_any[carrier] && seq < last_seq[carrier]) begin
        wraps[carrier]++;
        coverage.sample_event(8);
      end
      seen_any[carrier] = 1;
      last_seq[carrier] = seq;
      matched[carrier]++;
      dropped[carrier] += skipped;
      if (skipped > 0) coverage.sample_event(5);
      coverage.sample_beat(int'(beat[29:28]), active_mu[carrier], active_step[carrier], drop);
      if (record_enable) recorded[carrier].push_back(beat);
      if (beats_file != 0) $fdisplay(beats_file, "%0d %0d %016h", carrier, seq, beat);
      if (carrier == trace_carrier) begin
        bit signed [5:0] llr[4];
        for (int k = 0; k < 4; k++) llr[k] = beat[6*k+:6];
        note($sformatf("carrier %0d SEQ %0d beat %016h LLR %0d %0d %0d %0d HARD %h MOD %0d locks %b%b",
                       carrier, seq, beat, llr[0], llr[1], llr[2], llr[3], beat[27:24],
                       beat[29:28], beat[30], beat[31]));
      end
    endfunction

    function void final_check();
      pull_all(1);
      foreach (expected[c]) begin
        int late = 0;
        foreach (expected[c][k])
          if (now - expected[c][k].cycle > longint'(age_limit)) late++;
        if (late > 0)
          fail($sformatf("carrier %0d: %0d model symbols never delivered, first SEQ %0d", c,
                         late, expected[c][0].beat[47:32]));
      end
    endfunction
  endclass

  class pzl_source;
    virtual pzl_tb_if vif;
    int num_carriers;
    pzl_random rng;
    bit [31:0] words[$];
    int position;
    bit running;
    bit loop;
    int gap_ppm;
    int slot_error_ppm;
    int forced_gaps;
    int forced_slot_errors;
    int inserted_gaps;
    int inserted_slot_errors;

    function new(virtual pzl_tb_if bus, int carriers, pzl_random random);
      vif = bus;
      num_carriers = carriers;
      rng = random;
    endfunction

    function void load(string path);
      int fd;
      bit [31:0] word;
      words.delete();
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        fail($sformatf("cannot open stimulus %s", path));
        return;
      end
      while ($fread(word, fd) == 4) words.push_back(word);
      $fclose(fd);
      if (words.size() % num_carriers != 0)
        fail($sformatf("stimulus %s holds %0d words, not a multiple of %0d", path, words.size(),
                       num_carriers));
      position = 0;
    endfunction

    function void drive();
      bit [31:0] word;
      bit valid;
      int slot;
      bit [23:0] data;

      if (!running) begin
        vif.s_tvalid <= 1'b0;
        vif.s_tdata <= 24'(rng.next());
        vif.s_tuser <= 5'(rng.next());
        return;
      end

      if (position >= words.size() && loop) position = 0;
      slot = position % num_carriers;
      if (position < words.size()) word = words[position];
      else word = 32'(slot) << 24;
      position++;

      valid = word[31];
      data = word[23:0];
      if (forced_gaps > 0) begin
        valid = 0;
        forced_gaps--;
      end else if (valid && gap_ppm > 0 && rng.chance_ppm(gap_ppm)) begin
        valid = 0;
        inserted_gaps++;
      end

      if (valid && (forced_slot_errors > 0 || rng.chance_ppm(slot_error_ppm))) begin
        if (forced_slot_errors > 0) forced_slot_errors--;
        slot = (slot + 1 + rng.below(num_carriers - 1)) % num_carriers;
        inserted_slot_errors++;
      end

      // drive junk on idle cycles so that an ignored tdata is checked too
      vif.s_tvalid <= valid;
      vif.s_tdata <= valid ? data : 24'(rng.next());
      vif.s_tuser <= valid ? 5'(slot) : 5'(rng.next() % 64'(num_carriers));
    endfunction
  endclass

  class pzl_sink;
    virtual pzl_tb_if vif;
    pzl_random rng;
    pzl_coverage coverage;
    int ready_percent = 100;
    int stall_ppm;
    int stall_max = 64;
    int stall_left;
    int stall_run;
    int stalled_cycles;

    function new(virtual pzl_tb_if bus, pzl_random random, pzl_coverage cov);
      vif = bus;
      rng = random;
      coverage = cov;
    endfunction

    function void drive();
      bit ready;
      if (stall_left > 0) begin
        stall_left--;
        ready = 0;
      end else if (stall_ppm > 0 && rng.chance_ppm(stall_ppm)) begin
        stall_left = rng.below(stall_max);
        ready = 0;
      end else begin
        ready = rng.below(100) < ready_percent;
      end
      if (!ready) begin
        stall_run++;
        stalled_cycles++;
      end else if (stall_run > 0) begin
        coverage.sample_stall(stall_run);
        stall_run = 0;
      end
      vif.m_tready <= ready;
    endfunction

    function void always_ready();
      ready_percent = 100;
      stall_ppm = 0;
      stall_left = 0;
    endfunction
  endclass

  class pzl_apb_driver;
    virtual pzl_tb_if vif;
    int last_wait;

    function new(virtual pzl_tb_if bus);
      vif = bus;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    // starts after a checked cycle and returns after the completing one
    task access(input bit write, input int addr, input int data, input bit [3:0] strb,
                output int rdata, output bit error);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= 16'(addr);
      vif.pwdata <= write ? data : 32'hDEAD_BEEF;
      vif.pstrb <= write ? strb : 4'b0;
      vif.pprot <= 3'(addr);
      @(cycle_done);
      vif.penable <= 1'b1;
      last_wait = 0;
      forever begin
        @(cycle_done);
        if (vif.pready === 1'b1) break;
        last_wait++;
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask
  endclass

  class pzl_env;
    virtual pzl_tb_if vif;
    int num_carriers;
    chandle model;
    pzl_random rng;
    pzl_coverage coverage;
    pzl_scoreboard scoreboard;
    pzl_source source;
    pzl_sink sink;
    pzl_apb_driver apb;
    string stim_dir;
    bit strict_status;

    // reset tracking
    int high_edges;
    bit in_reset;
    longint first_post_reset;
    longint last_apb_complete;

    // output stability
    bit held_valid;
    bit [63:0] held_beat;

    // independent ingress view
    bit aligned;
    int slot_counter;
    int resync_stop;
    int gaps_seen[];
    int slot_errors_seen;
    int samples_processed[];
    int beats_seen;

    // configuration as written
    int shadow_cfg[];
    int shadow_step[];
    int active_cfg[];

    function new(virtual pzl_tb_if bus, int carriers, longint seed);
      string path;
      pzl_random source_random;
      pzl_random sink_random;
      vif = bus;
      num_carriers = carriers;
      rng = new(seed);
      model = pzl_model_create(carriers);
      if (model == null) $fatal(1, "model could not be created");
      coverage = new();
      scoreboard = new(model, carriers, coverage);
      source_random = new(seed + 1);
      sink_random = new(seed + 2);
      source = new(bus, carriers, source_random);
      sink = new(bus, sink_random, coverage);
      apb = new(bus);
      gaps_seen = new[carriers];
      samples_processed = new[carriers];
      shadow_cfg = new[carriers];
      shadow_step = new[carriers];
      active_cfg = new[carriers];
      if (!$value$plusargs("STIM_DIR=%s", stim_dir)) stim_dir = "build/tb/stim";
      strict_status = $test$plusargs("STRICT_STATUS");
      void'($value$plusargs("TRACE_CARRIER=%d", scoreboard.trace_carrier));
      if ($value$plusargs("BEATS_FILE=%s", path)) scoreboard.beats_file = $fopen(path, "w");
      vif.s_tvalid = 1'b0;
      vif.s_tdata = 0;
      vif.s_tuser = 0;
      vif.m_tready = 1'b0;
      reset_view();
    endfunction

    function void reset_view();
      aligned = 0;
      resync_stop = 0;
      slot_errors_seen = 0;
      foreach (gaps_seen[c]) begin
        gaps_seen[c] = 0;
        samples_processed[c] = 0;
      end
      foreach (shadow_cfg[c]) begin
        shadow_cfg[c] = CFG_RESET;
        shadow_step[c] = 'h8000_0000;
        active_cfg[c] = CFG_RESET;
        scoreboard.active_mu[c] = (CFG_RESET >> 3) & 3;
        scoreboard.active_step[c] = 'h8000_0000;
      end
    endfunction

    // per-cycle model, checks and stimulus
    task clock_loop();
      forever begin
        @(posedge vif.clk);
        now++;
        sample_cycle();
        source.drive();
        sink.drive();
        ->cycle_done;
      end
    endtask

    // bits of a read that the model predicts in every cycle
    function int exact_mask(int addr);
      int offset;
      if (addr == REG_IRQ_STATUS)
        return strict_status ? ~(1 << IRQ_DROP) : (1 << IRQ_SLOT_ERROR) | (1 << IRQ_GAP);
      if (addr < CARRIER_BASE || addr >= CARRIER_BASE + CARRIER_STRIDE * num_carriers) return -1;
      offset = (addr - CARRIER_BASE) % CARRIER_STRIDE;
      if (offset == CREG_DROPS) return 0;
      if (offset == CREG_CSTATUS || offset == CREG_ESN0 || offset == CREG_FREQ ||
          offset == CREG_AGC_GAIN)
        return strict_status ? -1 : 0;
      return -1;
    endfunction

    function void observe_write(int addr, int data);
      int carrier;
      int offset;
      if (addr == REG_COMMIT) begin
        for (int c = 0; c < num_carriers; c++)
          if (data[c]) begin
            coverage.sample_event(active_cfg[c][0] && source.running ? 4 : 3);
            active_cfg[c] = shadow_cfg[c];
            scoreboard.active_mu[c] = (shadow_cfg[c] >> 3) & 3;
            scoreboard.active_step[c] = shadow_step[c];
          end
      end else if (addr == REG_CTRL && data[0]) begin
        coverage.sample_event(2);
        resync_stop = num_carriers + 1;
      end
      if (addr >= CARRIER_BASE && addr < CARRIER_BASE + CARRIER_STRIDE * num_carriers) begin
        carrier = (addr - CARRIER_BASE) / CARRIER_STRIDE;
        offset = (addr - CARRIER_BASE) % CARRIER_STRIDE;
        if (offset == CREG_CFG) shadow_cfg[carrier] = data & 'hFF;
        if (offset == CREG_STEP) shadow_step[carrier] = data;
      end
    endfunction

    function void sample_cycle();
      int addr;
      int want_data;
      int want_error;
      bit post_reset;

      if (vif.rst_n !== 1'b1) begin
        if (!in_reset) begin
          pzl_model_reset(model);
          scoreboard.clear();
          reset_view();
          coverage.sample_event(6);
        end
        in_reset = 1;
        high_edges = 0;
        held_valid = 0;
        if (vif.s_tready !== 1'b0) fail("s_axis_tready high during reset");
        if (vif.m_tvalid !== 1'b0) fail("m_axis_tvalid high during reset");
        if (vif.pready !== 1'b0) fail("pready high during reset");
        return;
      end
      in_reset = 0;

      // pready rises in the first cycle after the internal reset, tready one cycle later
      if (high_edges < 4) begin
        high_edges++;
        if (high_edges == 3) first_post_reset = now;
      end
      post_reset = high_edges >= 3;
      if (vif.s_tready !== (high_edges >= 4))
        fail($sformatf("s_axis_tready %b in cycle %0d after rst_n was sampled high", vif.s_tready,
                       high_edges));
      if (!post_reset) begin
        if (vif.pready !== 1'b0) fail("pready high during the internal reset");
        if (vif.m_tvalid !== 1'b0) fail("m_axis_tvalid high during the internal reset");
        if (vif.irq !== 1'b0) fail("irq high during the internal reset");
        return;
      end

      // apb completion, before the input of the same cycle
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
        addr = int'(vif.paddr);
        if (vif.pwrite) begin
          want_error = pzl_model_apb_write(model, addr, int'(vif.pwdata), int'(vif.pstrb));
          if (vif.pslverr !== want_error[0])
            fail($sformatf("write %04h = %08h strb %b: PSLVERR %b, model %0d", addr, vif.pwdata,
                           vif.pstrb, vif.pslverr, want_error));
          if (vif.pslverr === 1'b0) observe_write(addr & 'hFFFC, int'(vif.pwdata));
        end else begin
          want_error = pzl_model_apb_read(model, addr, want_data);
          if (vif.pslverr !== want_error[0])
            fail($sformatf("read %04h: PSLVERR %b, model %0d", addr, vif.pslverr, want_error));
          else if ((vif.prdata & exact_mask(addr & 'hFFFC)) !== (want_data & exact_mask(addr & 'hFFFC)))
            fail($sformatf("read %04h: %08h, model %08h", addr, vif.prdata, want_data));
        end
        if (vif.pslverr === 1'b1) coverage.sample_event(7);
        last_apb_complete = now;
      end

      pzl_model_cycle(model, int'(vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1),
                      int'(vif.s_tdata), int'(vif.s_tuser));
      if (vif.s_tready === 1'b1) observe_input();

      // output beat
      if (held_valid) begin
        if (vif.m_tvalid !== 1'b1) fail("m_axis_tvalid fell while tready was low");
        else if (vif.m_tdata !== held_beat)
          fail($sformatf("beat changed under backpressure: %016h to %016h", held_beat,
                         vif.m_tdata));
      end
      if (vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) begin
        scoreboard.check_beat(vif.m_tdata);
        beats_seen++;
      end
      held_valid = vif.m_tvalid === 1'b1 && vif.m_tready !== 1'b1;
      held_beat = vif.m_tdata;

      if (now % 64 == 0) scoreboard.pull_all();
    endfunction

    // follows the slot counter from the port, for counts that do not need the model
    function void observe_input();
      int carrier;
      if (resync_stop > 0) begin
        if (resync_stop <= num_carriers) begin
          resync_stop--;
          if (resync_stop == 0) aligned = 0;
          return;
        end
        resync_stop--;
      end
      if (!aligned) begin
        if (vif.s_tvalid !== 1'b1) return;
        aligned = 1;
        slot_counter = int'(vif.s_tuser) % num_carriers;
      end else begin
        slot_counter = (slot_counter + 1) % num_carriers;
      end
      carrier = slot_counter;
      if (vif.s_tvalid === 1'b1 && int'(vif.s_tuser) != slot_counter) begin
        slot_errors_seen++;
        coverage.sample_event(1);
      end else if (active_cfg[carrier][0]) begin
        samples_processed[carrier]++;
        if (vif.s_tvalid !== 1'b1) begin
          gaps_seen[carrier]++;
          coverage.sample_event(0);
        end
      end
    endfunction

    task wait_cycles(int count);
      repeat (count) @(cycle_done);
    endtask

    task reset(int cycles = 20);
      vif.rst_n <= 1'b0;
      wait_cycles(cycles);
      vif.rst_n <= 1'b1;
      wait_cycles(3);
    endtask

    task write(int addr, int data, bit [3:0] strb = 4'hF, output bit error);
      int unused;
      apb.access(1, addr, data, strb, unused, error);
    endtask

    task read(int addr, output int data, output bit error);
      apb.access(0, addr, 0, 4'h0, data, error);
    endtask

    task write_ok(int addr, int data);
      bit error;
      write(addr, data, 4'hF, error);
      if (error) fail($sformatf("write %04h = %08h refused", addr, data));
    endtask

    task write_refused(int addr, int data, bit [3:0] strb = 4'hF);
      bit error;
      write(addr, data, strb, error);
      if (!error) fail($sformatf("write %04h = %08h strb %b accepted, PSLVERR expected", addr,
                                 data, strb));
    endtask

    task read_value(int addr, output int data);
      bit error;
      read(addr, data, error);
      if (error) fail($sformatf("read %04h refused", addr));
    endtask

    task expect_read(int addr, int want, int mask = -1);
      int data;
      read_value(addr, data);
      if ((data & mask) != (want & mask))
        fail($sformatf("read %04h = %08h, expected %08h (mask %08h)", addr, data, want, mask));
    endtask

    function string stim_path(string scenario);
      return $sformatf("%s/%s-n%0d", stim_dir, scenario, num_carriers);
    endfunction

    // register writes of a scenario, commit last
    task configure(string scenario, bit do_commit = 1);
      int fd;
      int addr;
      int data;
      fd = $fopen({stim_path(scenario), ".regs"}, "r");
      if (fd == 0) begin
        fail({"cannot open ", stim_path(scenario), ".regs"});
        return;
      end
      while ($fscanf(fd, "%h %h\n", addr, data) == 2) begin
        if (addr == REG_COMMIT && !do_commit) continue;
        write_ok(addr, data);
      end
      $fclose(fd);
    endtask

    task wait_commit_clear(int mask, int limit);
      int data;
      int polls = 0;
      forever begin
        read_value(REG_COMMIT, data);
        if ((data & mask) == 0) break;
        polls++;
        if (polls * 2 > limit) begin
          fail($sformatf("COMMIT still %08h after %0d cycles", data, limit));
          break;
        end
      end
    endtask

    // a direct apply keeps its commit pending while the units load their active rows
    function int load_lag();
      return 2 * num_carriers;
    endfunction

    // one symbol at 4 samples per symbol to reach the mark, then the pipeline and the drain
    function int marked_commit_limit();
      return 8 * num_carriers + DRAIN_CYCLES + 200;
    endfunction

    task start(string scenario, int reset_cycles = 20);
      source.running = 0;
      reset(reset_cycles);
      source.load({stim_path(scenario), ".bin"});
      configure(scenario);
      wait_commit_clear((1 << num_carriers) - 1, 64 + load_lag());
      source.running = 1;
    endtask

    task drain(int cycles = 0);
      sink.always_ready();
      source.gap_ppm = 0;
      source.slot_error_ppm = 0;
      wait_cycles(cycles > 0 ? cycles : scoreboard.age_limit + FIFO_DEPTH * num_carriers);
    endtask

    function int enabled_mask();
      int mask = 0;
      for (int c = 0; c < num_carriers; c++) if (active_cfg[c][0]) mask |= 1 << c;
      return mask;
    endfunction

    // symbols against the rate set by STEP, independent of the model
    function void check_symbol_rate(int mask, int margin = 64);
      for (int c = 0; c < num_carriers; c++) begin
        real sps;
        real nominal;
        int accounted;
        if (!mask[c]) continue;
        sps = 2.0 * real'(longint'(unsigned'(shadow_step[c]))) / 1073741824.0;
        nominal = real'(samples_processed[c]) / sps;
        accounted = scoreboard.matched[c] + scoreboard.dropped[c];
        if (real'(accounted) < 0.97 * nominal - margin || real'(accounted) > 1.03 * nominal + 4)
          fail($sformatf("carrier %0d: %0d symbols for %0d samples at %0.3f samples per symbol",
                         c, accounted, samples_processed[c], sps));
      end
    endfunction

    function void report();
      int total = 0;
      int drops = 0;
      scoreboard.final_check();
      if (scoreboard.beats_file != 0) $fclose(scoreboard.beats_file);
      foreach (scoreboard.matched[c]) begin
        total += scoreboard.matched[c];
        drops += scoreboard.dropped[c];
      end
      note($sformatf("%0d beats matched, %0d dropped, %0d slot errors, %0d stalled cycles",
                     total, drops, slot_errors_seen, sink.stalled_cycles));
      coverage.report();
    endfunction
  endclass

endpackage
