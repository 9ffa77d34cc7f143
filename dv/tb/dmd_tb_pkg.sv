// =============================================================================
// dmd_tb_pkg.sv : top-level testbench models and scoreboard
// =============================================================================

package dmd_tb_pkg;
  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BEAT_W = VEC_DATA_W;
  localparam int CMD_DATA_W = PRIOR_DATA_W > VEC_DATA_W ? PRIOR_DATA_W : VEC_DATA_W;
  localparam int PRIOR_FIFO_BEATS = 4;
  localparam int PRIOR_TAKE_CYCLES = 2;
  localparam int LANE_W = 32;
  localparam logic [31:0] ID_VALUE = 32'h444D_4401;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_LATENCY = 12'h008;
  localparam int RESET_LOW_EDGES = 4;
  localparam int RESET_WINDOW_EDGES = 2;
  localparam int QUIET_RESET_EDGES = 16;
  localparam int DEFAULT_TIMEOUT = 2_000_000;
  localparam int DRAIN_EDGES = 2 * LATENCY + 64;

  // APB wait states: every access, an N0 write at or above the floor and an
  // LLR write
  localparam int APB_WAITS = 2;
  localparam int APB_N0_WAITS = 77;
  localparam int APB_LLR_WAITS = 41;
  localparam logic [11:0] CTX_REG_BASE = 12'h100;
  localparam logic [11:0] CTX_REG_LIMIT = 12'h200;
  localparam logic [5:0] CTX_N0_OFFSET = 6'h04;
  localparam logic [5:0] CTX_LLR_OFFSET = 6'h08;
  localparam logic [31:0] N0_FLOOR = 32'd16;

  typedef enum int {
    STREAM_CHAN  = 0,
    STREAM_VEC   = 1,
    STREAM_REC   = 2,
    STREAM_PRIOR = 3
  } stream_e;

  typedef enum int {
    CMD_BEAT,
    CMD_GAP,
    CMD_WAIT,
    CMD_POST,
    CMD_RESET,
    CMD_WRITE,
    CMD_WRITE_ERR,
    CMD_READ,
    CMD_POLL,
    CMD_DELAY,
    CMD_COUNT,
    CMD_PACE,
    CMD_READ_ERR,
    CMD_IRQ
  } cmd_kind_e;

  typedef struct packed {
    logic [REC_USER_W-1:0] user;
    logic                  last;
    logic [REC_DATA_W-1:0] data;
  } rec_beat_t;

  typedef string string_q_t[$];

  // Stream ports, each of its own widths
  typedef virtual dmd_axis_if #(
      .USER_W(CHAN_USER_W),
      .DATA_W(CHAN_DATA_W)
  ) chan_vif_t;
  typedef virtual dmd_axis_if #(
      .USER_W(VEC_USER_W),
      .DATA_W(VEC_DATA_W)
  ) vec_vif_t;
  typedef virtual dmd_axis_if #(
      .USER_W(PRIOR_USER_W),
      .DATA_W(PRIOR_DATA_W)
  ) prior_vif_t;

  // ---------------------------------------------------------------------------
  // One line of a stimulus file
  // ---------------------------------------------------------------------------
  class dmd_cmd;
    cmd_kind_e                  kind;
    int                         line;
    logic      [VEC_USER_W-1:0] user;
    logic                       last;
    logic      [CMD_DATA_W-1:0] data;
    int                         lanes;
    logic      [          11:0] addr;
    logic      [          31:0] value;
    logic      [          31:0] mask;
    logic      [           3:0] strb = 4'hF;
    logic      [           2:0] prot = 3'b000;
    longint                     count;
    longint                     count_max;
    stream_e                    stream;
    string                      name;
    bit                         internal;
  endclass

  // ---------------------------------------------------------------------------
  // Text helpers
  // ---------------------------------------------------------------------------
  function automatic bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // Splits a line into words, dropping everything from '#'
  function automatic string_q_t split_words(string text);
    string_q_t words;
    string     word;
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      byte c = text.getc(i);
      if (c == "#") break;
      if (is_space(c)) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
    return words;
  endfunction

  function automatic bit is_hex(string word);
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c = word.getc(i);
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) return 0;
    end
    return 1;
  endfunction

  function automatic bit is_decimal(string word);
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c = word.getc(i);
      if (!(c >= "0" && c <= "9")) return 0;
    end
    return 1;
  endfunction

  // Bits above the hex digits given must be zero for the field width
  function automatic int hex_bits(string word);
    int skip = 0;
    while (skip < word.len() - 1 && word.getc(skip) == "0") skip++;
    return 4 * (word.len() - skip);
  endfunction

  // ---------------------------------------------------------------------------
  // Random source, identical in every simulator
  // ---------------------------------------------------------------------------
  class dmd_rand;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit chance(int percent);
      if (percent <= 0) return 0;
      if (percent >= 100) return 1;
      return (next() % 100) < percent;
    endfunction
  endclass

  typedef class dmd_env;

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------
  class dmd_apb_host;
    dmd_env                   env;
    virtual dmd_apb_if        vif;
    dmd_cmd                   script       [$];
    dmd_cmd                   preamble     [$];
    int                       position;
    bit                       running;
    bit                       at_marker;

    // Bus phase: 0 idle, 1 setup driven, 2 access driven
    int                       bus_phase;
    dmd_cmd                   current;
    int                       delay;
    bit                       first_access;
    int                       waits;

    // Values driven on the next cycle
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic              [11:0] paddr;
    logic              [31:0] pwdata;
    logic              [ 3:0] pstrb;
    logic              [ 2:0] pprot;

    function new(dmd_env env, virtual dmd_apb_if vif);
      this.env = env;
      this.vif = vif;
    endfunction

    function void drive_idle();
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = '0;
      pwdata  = '0;
      pstrb   = '0;
      pprot   = '0;
    endfunction

    function dmd_cmd internal_read(logic [11:0] addr);
      dmd_cmd cmd = new();
      cmd.kind     = CMD_READ;
      cmd.internal = 1;
      cmd.addr     = addr;
      cmd.mask     = '1;
      cmd.line     = 0;
      return cmd;
    endfunction

    // Every phase opens with a read of ID, started on the first edge after the
    // internal reset ends
    function void start(bit first_phase);
      running      = 1;
      at_marker    = 0;
      bus_phase    = 0;
      delay        = 0;
      first_access = 1;
      preamble.delete();
      preamble.push_back(internal_read(ADDR_ID));
      if (first_phase) begin
        preamble.push_back(internal_read(ADDR_LATENCY));
        preamble.push_back(internal_read(ADDR_BUILD));
      end
      step();
    endfunction

    function void abort();
      running   = 0;
      at_marker = 0;
      bus_phase = 0;
      delay     = 0;
      current   = null;
      preamble.delete();
      while (position < script.size() && script[position].kind != CMD_RESET) position++;
      if (position < script.size()) position++;
      drive_idle();
    endfunction

    function bit finished();
      return position >= script.size() && bus_phase == 0 && preamble.size() == 0;
    endfunction

    function string where();
      if (current != null && current.internal)
        return $sformatf("phase preamble read %03h", current.addr);
      if (current != null) return $sformatf("apb.txt line %0d", current.line);
      if (position < script.size()) return $sformatf("apb.txt line %0d", script[position].line);
      return "apb.txt end";
    endfunction

    function void complete(logic [31:0] rdata, logic slverr);
      dmd_cmd cmd = current;
      case (cmd.kind)
        CMD_WRITE: begin
          if (slverr !== 1'b0)
            env.fail($sformatf(
                     "apb.txt line %0d: write %03h data %08h: expected PSLVERR 0, seen %b",
                     cmd.line,
                     cmd.addr,
                     cmd.value,
                     slverr
                     ));
        end
        CMD_WRITE_ERR: begin
          if (slverr !== 1'b1)
            env.fail($sformatf(
                     "apb.txt line %0d: write %03h data %08h: expected PSLVERR 1, seen %b",
                     cmd.line,
                     cmd.addr,
                     cmd.value,
                     slverr
                     ));
        end
        CMD_READ: begin
          if (cmd.internal) env.note_internal_read(cmd.addr, rdata, slverr);
          else begin
            if (slverr !== 1'b0)
              env.fail($sformatf(
                       "apb.txt line %0d: read %03h: expected PSLVERR 0, seen %b",
                       cmd.line,
                       cmd.addr,
                       slverr
                       ));
            if ((rdata & cmd.mask) !== (cmd.value & cmd.mask))
              env.fail($sformatf(
                       "apb.txt line %0d: read %03h mask %08h: expected %08h, seen %08h",
                       cmd.line,
                       cmd.addr,
                       cmd.mask,
                       cmd.value & cmd.mask,
                       rdata & cmd.mask
                       ));
          end
        end
        CMD_READ_ERR: begin
          if (slverr !== 1'b1)
            env.fail($sformatf(
                     "apb.txt line %0d: read %03h: expected PSLVERR 1, seen %b",
                     cmd.line,
                     cmd.addr,
                     slverr
                     ));
          if ((rdata & cmd.mask) !== (cmd.value & cmd.mask))
            env.fail($sformatf(
                     "apb.txt line %0d: refused read %03h mask %08h: expected %08h, seen %08h",
                     cmd.line,
                     cmd.addr,
                     cmd.mask,
                     cmd.value & cmd.mask,
                     rdata & cmd.mask
                     ));
        end
        CMD_POLL: begin
          if (slverr !== 1'b0)
            env.fail($sformatf(
                     "apb.txt line %0d: poll %03h: expected PSLVERR 0, seen %b",
                     cmd.line,
                     cmd.addr,
                     slverr
                     ));
          if ((rdata & cmd.mask) !== (cmd.value & cmd.mask)) begin
            // Poll again from a new setup phase
            begin_transfer(cmd);
            return;
          end
        end
        default: ;
      endcase
      current = null;
      if (!cmd.internal) position++;
    endfunction

    // An N0 write at or above the floor and an LLR write wait for their
    // derived terms
    function int expected_waits(dmd_cmd cmd);
      bit write = cmd.kind == CMD_WRITE || cmd.kind == CMD_WRITE_ERR;
      bit n0 = cmd.addr >= CTX_REG_BASE && cmd.addr < CTX_REG_LIMIT &&
          cmd.addr[5:0] == CTX_N0_OFFSET;
      bit llr = cmd.addr >= CTX_REG_BASE && cmd.addr < CTX_REG_LIMIT &&
          cmd.addr[5:0] == CTX_LLR_OFFSET;
      if (write && llr) return APB_LLR_WAITS;
      return write && n0 && cmd.value >= N0_FLOOR ? APB_N0_WAITS : APB_WAITS;
    endfunction

    function void begin_transfer(dmd_cmd cmd);
      bit write = cmd.kind == CMD_WRITE || cmd.kind == CMD_WRITE_ERR;
      current   = cmd;
      bus_phase = 1;
      waits     = 0;
      psel      = 1'b1;
      penable   = 1'b0;
      pwrite    = write;
      paddr     = cmd.addr;
      pwdata    = write ? cmd.value : 32'h0;
      pstrb     = write ? cmd.strb : 4'h0;
      pprot     = cmd.prot;
    endfunction

    // Consumes control lines and starts the next transfer, if any
    function void advance();
      if (preamble.size() > 0) begin
        begin_transfer(preamble.pop_front());
        return;
      end
      while (position < script.size()) begin
        dmd_cmd cmd = script[position];
        case (cmd.kind)
          CMD_WRITE, CMD_WRITE_ERR, CMD_READ, CMD_READ_ERR, CMD_POLL: begin
            begin_transfer(cmd);
            return;
          end
          // irq as seen in this cycle
          CMD_IRQ: begin
            if (env.sys.irq !== cmd.value[0])
              env.fail($sformatf(
                       "apb.txt line %0d: irq expected %b, seen %b",
                       cmd.line,
                       cmd.value[0],
                       env.sys.irq
                       ));
            position++;
          end
          CMD_DELAY: begin
            if (cmd.count == 0) begin
              position++;
              continue;
            end
            if (delay == 0) begin
              delay = int'(cmd.count);
            end
            if (delay > 0) begin
              delay--;
              if (delay > 0) return;
            end
            position++;
            return;
          end
          CMD_POST: begin
            env.post(cmd.name);
            position++;
          end
          CMD_WAIT: begin
            if (!env.posted(cmd.name)) return;
            position++;
          end
          CMD_COUNT: begin
            if (env.phase_count[cmd.stream] < cmd.count) return;
            position++;
          end
          CMD_RESET: begin
            at_marker = 1;
            return;
          end
          default: begin
            env.fail($sformatf("apb.txt line %0d: command not valid here", cmd.line));
            position++;
          end
        endcase
      end
    endfunction

    function void step();
      int expected;
      if (!running) return;
      if (bus_phase == 2) begin
        if (vif.pready === 1'b1) begin
          expected = expected_waits(current);
          if (waits != expected)
            env.fail($sformatf(
                     "%s: access completed after %0d wait states, expected %0d%s",
                     where(),
                     waits,
                     expected,
                     first_access ? " (first access after reset)" : ""
                     ));
          first_access = 0;
          bus_phase    = 0;
          complete(vif.prdata, vif.pslverr);
          if (bus_phase != 0) return;
        end else begin
          if (vif.pready !== 1'b0) env.fail($sformatf("%s: PREADY is %b", where(), vif.pready));
          waits++;
          return;
        end
      end else if (bus_phase == 1) begin
        bus_phase = 2;
        penable   = 1'b1;
        return;
      end
      drive_idle();
      advance();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Channel estimator and demodulator source
  // ---------------------------------------------------------------------------
  class dmd_stream_source #(
      int USER_W = VEC_USER_W,
      int DATA_W = VEC_DATA_W
  );
    typedef virtual dmd_axis_if #(
        .USER_W(USER_W),
        .DATA_W(DATA_W)
    ) vif_t;

    dmd_env                              env;
    vif_t                                vif;
    stream_e                             stream;
    string                               file_name;
    dmd_cmd                              script      [$];
    dmd_rand                             rng;
    dmd_rand                             fill_rng;
    int                                  gap_percent;
    bit                                  fill_random;
    bit                                  fill_unknown;
    int                                  position;
    bit                                  running;
    bit                                  at_marker;
    bit                                  presenting;
    bit                                  first_beat;
    bit                                  first_check;
    int                                  gap;

    // Wait of the next beat, from a P line
    bit                                  pace_next;
    longint                              pace_min;
    longint                              pace_max;
    bit                                  paced;
    longint                              paced_min;
    longint                              paced_max;
    longint                              waited;
    int                                  paced_line;

    // Values driven on the next cycle
    logic                                tvalid;
    logic               [    DATA_W-1:0] tdata;
    logic               [    USER_W-1:0] tuser;
    logic                                tlast;

    function new(dmd_env env, vif_t vif, stream_e stream, string file_name, int unsigned seed,
                 int gap_percent);
      this.env         = env;
      this.vif         = vif;
      this.stream      = stream;
      this.file_name   = file_name;
      this.rng         = new(seed);
      this.fill_rng    = new(seed ^ 32'h5A5A_0F0F);
      this.gap_percent = gap_percent;
      this.tvalid      = 1'b0;
      this.tdata       = '0;
      this.tuser       = '0;
      this.tlast       = 1'b0;
    endfunction

    function void drive_idle();
      tvalid = 1'b0;
    endfunction

    function void start();
      running     = 1;
      at_marker   = 0;
      presenting  = 0;
      first_beat  = 1;
      first_check = 0;
      gap         = 0;
      pace_next   = 0;
      paced       = 0;
      step();
    endfunction

    function void abort();
      running    = 0;
      at_marker  = 0;
      presenting = 0;
      while (position < script.size() && script[position].kind != CMD_RESET) position++;
      if (position < script.size()) position++;
      drive_idle();
    endfunction

    function bit finished();
      return position >= script.size() && !presenting;
    endfunction

    function string where();
      if (position < script.size())
        return $sformatf("%s line %0d", file_name, script[position].line);
      return $sformatf("%s end", file_name);
    endfunction

    function int program_line();
      return position < script.size() ? script[position].line : 0;
    endfunction

    function void fetch();
      while (position < script.size()) begin
        dmd_cmd cmd = script[position];
        case (cmd.kind)
          CMD_GAP: begin
            gap += int'(cmd.count);
            position++;
          end
          CMD_PACE: begin
            pace_next = 1;
            pace_min  = cmd.count;
            pace_max  = cmd.count_max;
            position++;
          end
          CMD_POST: begin
            env.post(cmd.name);
            position++;
          end
          CMD_WAIT: begin
            if (!env.posted(cmd.name)) return;
            position++;
          end
          CMD_RESET: begin
            at_marker = 1;
            return;
          end
          CMD_BEAT: begin
            if (gap > 0) begin
              gap--;
              return;
            end
            if (!first_beat && rng.chance(gap_percent)) return;

            // The first beat of the channel or prior stream after a reset
            // must go through on the first edge at which the port can accept
            first_check = first_beat && stream inside {STREAM_CHAN, STREAM_PRIOR} &&
                env.release_edge <= 1;
            first_beat  = 0;
            presenting  = 1;
            paced       = pace_next;
            paced_min   = pace_min;
            paced_max   = pace_max;
            paced_line  = cmd.line;
            pace_next   = 0;
            waited      = 0;
            tvalid      = 1'b1;
            tdata       = DATA_W'(fill_lanes(cmd));
            tuser       = USER_W'(cmd.user);
            tlast       = cmd.last;
            return;
          end
          default: begin
            env.fail($sformatf("%s line %0d: command not valid here", file_name, cmd.line));
            position++;
          end
        endcase
      end
    endfunction

    // Lanes at or above the beat's antenna count carry zero, random data
    // (never all zero) or unknown values, as the case asks
    function logic [CMD_DATA_W-1:0] fill_lanes(dmd_cmd cmd);
      logic [CMD_DATA_W-1:0] data = cmd.data;
      logic [LANE_W-1:0] word;
      if (!(fill_random || fill_unknown) || cmd.lanes < 0) return data;
      for (int lane = cmd.lanes; lane < NRX_MAX; lane++) begin
        word = fill_rng.next();
        if (word == '0) word = 32'h8000_8000;
        if (fill_unknown) word = 'x;
        data[lane*LANE_W+:LANE_W] = word;
      end
      return data;
    endfunction

    // The wait is the number of cycles the beat was offered with tready low
    function void check_pace();
      string span;
      if (!env.pace_checks_on() || paced_min < 0) return;
      env.pace_checked++;
      span = $sformatf("%0d", paced_min);
      if (paced_max != paced_min) span = $sformatf("%0d to %0d", paced_min, paced_max);
      if (waited < paced_min || waited > paced_max)
        env.fail($sformatf(
                 "%s line %0d: accepted after %0d wait cycle(s), expected %s",
                 file_name,
                 paced_line,
                 waited,
                 span
                 ));
    endfunction

    function void step();
      if (!running) return;
      if (presenting) begin
        if (vif.tready === 1'b1) begin
          if (first_check && env.release_edge != RESET_WINDOW_EDGES + 1)
            env.fail($sformatf(
                     "%s: first beat after reset accepted on edge %0d after release, expected %0d",
                     file_name,
                     env.release_edge,
                     RESET_WINDOW_EDGES + 1
                     ));
          first_check = 0;
          if (paced) check_pace();
          env.note_accept(stream, program_line());
          presenting = 0;
          position++;
        end else begin
          if (vif.tready !== 1'b0) env.fail($sformatf("%s: tready is %b", where(), vif.tready));
          if (paced && paced_min < 0 && env.credit_free())
            env.fail($sformatf(
                     "%s line %0d: refused with a credit free, the credit came back late",
                     file_name,
                     paced_line
                     ));
          waited++;
          if (first_check && env.release_edge >= RESET_WINDOW_EDGES + 1) begin
            env.fail($sformatf(
                     "%s: first beat after reset not accepted on edge %0d after release",
                     file_name,
                     env.release_edge
                     ));
            first_check = 0;
          end
          return;
        end
      end
      drive_idle();
      fetch();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LDPC sink and record monitor
  // ---------------------------------------------------------------------------
  class dmd_record_sink;
    dmd_env            env;
    virtual dmd_rec_if vif;
    dmd_rand           rng;
    int                ready_percent;
    bit                held;
    rec_beat_t         held_beat;
    bit                presented;
    longint            valid_edge;
    logic              tready;

    // Scripted stall: cycles left, and whether the ready now driven is its own
    int                stall_left;
    bit                stall_driven;
    bit                stalled_now;

    function new(dmd_env env, virtual dmd_rec_if vif, int unsigned seed, int ready_percent);
      this.env           = env;
      this.vif           = vif;
      this.rng           = new(seed);
      this.ready_percent = ready_percent;
    endfunction

    function void clear();
      held         = 0;
      presented    = 0;
      stall_left   = 0;
      stall_driven = 0;
      stalled_now  = 0;
    endfunction

    function void step();
      rec_beat_t beat;
      logic      valid;
      logic      ready;
      valid = vif.tvalid;
      ready = vif.tready;
      beat  = '{user: vif.tuser, last: vif.tlast, data: vif.tdata};

      if (env.in_reset_window()) begin
        clear();
      end else if (valid !== 1'b0 && valid !== 1'b1) begin
        env.fail($sformatf("rec_tvalid is %b", valid));
        clear();
      end else begin
        if (held && (valid !== 1'b1 || beat !== held_beat))
          env.fail($sformatf(
                   "record stream changed while stalled: valid %b, tuser %h -> %h, tlast %b -> %b",
                   valid,
                   held_beat.user,
                   beat.user,
                   held_beat.last,
                   beat.last
                   ));
        env.check_offer(valid, valid && !presented);
        if (valid && !presented) begin
          presented  = 1;
          valid_edge = env.cycle;
        end
        held = valid && !ready;
        held_beat = beat;
        if (valid && ready) begin
          env.note_record(beat, valid_edge);
          presented = 0;
        end
      end

      // A stall starts in the cycle after its barrier is seen
      stalled_now = stall_driven;
      if (!env.in_reset_window()) env.note_sink(valid === 1'b1, stalled_now);
      if (stall_left == 0) stall_left = env.start_stall();
      stall_driven = stall_left > 0;
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else begin
        tready = rng.chance(ready_percent);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One scripted sink stall of the case
  // ---------------------------------------------------------------------------
  class dmd_stall;
    string  name;
    longint cycles;
    longint vectors;
    bit     started;
    bit     ended;
    longint first;
    longint last;
    longint clean;
    longint accepted;
  endclass

  class dmd_deposit;
    string       name;
    logic [11:0] addr;
    logic [31:0] value;
    bit          done;
  endclass

  // ---------------------------------------------------------------------------
  // Case, scoreboard and run control
  // ---------------------------------------------------------------------------
  class dmd_env;
    virtual dmd_sys_if sys;
    virtual dmd_apb_if apb_vif;
    chan_vif_t chan_vif;
    vec_vif_t vec_vif;
    prior_vif_t prior_vif;
    virtual dmd_rec_if rec_vif;

    dmd_apb_host host;
    dmd_stream_source #(CHAN_USER_W, CHAN_DATA_W) chan;
    dmd_stream_source #(VEC_USER_W, VEC_DATA_W) vec;
    dmd_stream_source #(PRIOR_USER_W, PRIOR_DATA_W) prior;
    dmd_record_sink sink;

    // Plusargs and case settings
    string case_dir;
    int unsigned seed;
    int sink_ready_percent;
    int src_gap_percent;
    int prior_gap_percent;
    longint timeout;
    longint reset_at;
    bit check_latency;
    bit trace;
    longint min_rate_num;
    longint min_rate_den;
    longint config_vectors;
    longint config_records;
    longint config_latency;
    bit fill_random;
    bit fill_unknown;
    string settings[string];
    dmd_stall stalls[$];
    dmd_deposit deposits[$];
    string reset_after_name;
    longint reset_after_cycles;
    bit reset_after_armed;
    int pace_lines;

    // Cycle checks between two barriers of one phase, from "cycles" lines
    int span_phase[$];
    string span_from[$];
    string span_to[$];
    longint span_min[$];
    longint span_max[$];

    // Expected records, split into phases by reset lines
    rec_beat_t expected[$];
    int phase_first[$];
    int phase_size[$];
    int vec_beats;

    // Run state
    longint cycle;
    int release_edge;
    bit rst_n_drive;
    int reset_low;
    bit reset_at_done;
    int resets;
    int phase;
    bit phase_cut[$];
    int quiet;
    int drain;
    bit draining;
    bit finished;
    bit barriers[string];
    longint barrier_cycle[string];
    longint phase_count[4];
    longint total_count[4];

    // Measurement
    longint accept_edges[$];
    int phase_records;
    longint first_accept;
    longint last_accept;
    longint phase_vectors;
    int latency_register;
    bit latency_read;
    longint latency_min;
    longint latency_max;
    longint latency_checked;
    longint latency_backlog;
    longint pace_checked;

    // Record offers and output buffer credits
    longint leave_edges[$];
    int credits_back;
    longint offers_fixed;
    longint offers_queued;
    longint credits_peak;
    longint credit_checks;

    // Prior stream: what each vector does at the head of the FIFO, from
    // pairing.txt, and the cycles in which the beats of this phase were
    // accepted and left the FIFO, in FIFO order. Late beats listed but not
    // yet accepted are pending.
    string pairing[$];
    int pairing_first[$];
    longint prior_accept_edges[$];
    longint prior_leave_edges[$];
    int leaves_before;
    longint drops_pending;
    longint prior_ready_checks;
    longint prior_drops;
    longint prior_head_checks;

    // Results
    int records_passed;
    int records_failed;
    int check_failures;

    function new(virtual dmd_sys_if sys, virtual dmd_apb_if apb_vif,
                 chan_vif_t chan_vif, vec_vif_t vec_vif, prior_vif_t prior_vif,
                 virtual dmd_rec_if rec_vif);
      this.sys       = sys;
      this.apb_vif   = apb_vif;
      this.chan_vif  = chan_vif;
      this.vec_vif   = vec_vif;
      this.prior_vif = prior_vif;
      this.rec_vif  = rec_vif;
    endfunction

    function void fail(string text);
      check_failures++;
      $error("[cycle %0d] %s", cycle, text);
    endfunction

    // The cycle of a barrier's first post in each phase is kept for the cycle
    // checks
    function void post(string name);
      string key = $sformatf("%0d:%s", phase, name);
      barriers[name] = 1;
      if (!barrier_cycle.exists(key)) barrier_cycle[key] = cycle;
    endfunction

    function bit posted(string name);
      return barriers.exists(name);
    endfunction

    function bit in_reset_window();
      return release_edge <= RESET_WINDOW_EDGES;
    endfunction

    // Waits are fixed only with every beat offered at once and the sink ready
    function bit pace_checks_on();
      return sink_ready_percent >= 100 && src_gap_percent == 0 && prior_gap_percent == 0;
    endfunction

    // -------------------------------------------------------------------------
    // Scripted sink stalls
    // -------------------------------------------------------------------------
    // Called by the sink when it is free: the length of a stall whose barrier
    // has been posted, which then holds ready low from the next cycle
    function int start_stall();
      foreach (stalls[i]) begin
        if (!stalls[i].started && posted(stalls[i].name)) begin
          stalls[i].started = 1;
          stalls[i].first   = cycle + 1;
          stalls[i].last    = cycle + stalls[i].cycles;
          $display("tb: sink stall %s from cycle %0d to %0d", stalls[i].name, stalls[i].first,
                   stalls[i].last);
          return int'(stalls[i].cycles);
        end
      end
      return 0;
    endfunction

    // The backlog of a stall is gone in the first cycle after it without a
    // valid record
    function void note_sink(bit valid, bit stalled);
      foreach (stalls[i]) begin
        if (!stalls[i].started) continue;
        if (!stalls[i].ended && !stalled && cycle > stalls[i].last) stalls[i].ended = 1;
        if (stalls[i].ended && stalls[i].clean < 0 && !valid) stalls[i].clean = cycle;
      end
    endfunction

    function void cut_stalls();
      foreach (stalls[i]) begin
        if (!stalls[i].started || stalls[i].ended) continue;
        if (stalls[i].last > cycle) stalls[i].last = cycle;
        stalls[i].ended = 1;
        if (stalls[i].clean < 0) stalls[i].clean = cycle;
      end
    endfunction

    // A record queued behind a stall is exempt from the exact latency
    function bit behind_stall(longint accept_edge);
      foreach (stalls[i]) begin
        if (stalls[i].started && stalls[i].first <= accept_edge + latency_register &&
            (stalls[i].clean < 0 || accept_edge <= stalls[i].clean))
          return 1;
      end
      return 0;
    endfunction

    function void load_stalls(string text);
      string_q_t words = split_words(text);
      longint value;
      if (words.size() == 0 || words.size() % 3 != 0) begin
        fail($sformatf("config.txt: sink_stall '%s' is not NAME CYCLES VECTORS ...", text));
        return;
      end
      for (int i = 0; i < words.size(); i += 3) begin
        dmd_stall stall = new();
        stall.name  = words[i];
        stall.clean = -1;
        if (!parse_decimal("config.txt", 0, words[i+1], value)) return;
        stall.cycles = value;
        if (!parse_decimal("config.txt", 0, words[i+2], value)) return;
        stall.vectors = value;
        if (stall.cycles <= 0)
          fail($sformatf("config.txt: sink stall %s has no cycles", stall.name));
        stalls.push_back(stall);
      end
    endfunction

    // Counter values that the testbench deposits once a barrier is posted
    function void load_deposits(string text);
      string_q_t words = split_words(text);
      logic [511:0] value;
      if (words.size() == 0 || words.size() % 3 != 0) begin
        fail($sformatf("config.txt: deposit '%s' is not NAME ADDR VALUE ...", text));
        return;
      end
      for (int i = 0; i < words.size(); i += 3) begin
        dmd_deposit deposit = new();
        deposit.name = words[i];
        if (!parse_hex("config.txt", 0, words[i+1], 12, value)) return;
        deposit.addr = value[11:0];
        if (!parse_hex("config.txt", 0, words[i+2], 32, value)) return;
        deposit.value = value[31:0];
        deposits.push_back(deposit);
      end
    endfunction

    function bit take_deposit(output logic [11:0] addr, output logic [31:0] value);
      foreach (deposits[i]) begin
        if (!deposits[i].done && posted(deposits[i].name)) begin
          deposits[i].done = 1;
          addr  = deposits[i].addr;
          value = deposits[i].value;
          $display("tb: cycle %0d deposit %08h into %03h", cycle, value, addr);
          return 1;
        end
      end
      return 0;
    endfunction

    function void load_reset_after(string text);
      string_q_t words = split_words(text);
      longint value;
      if (words.size() != 2 || !parse_decimal("config.txt", 0, words[1], value)) begin
        fail($sformatf("config.txt: reset_after '%s' is not NAME CYCLES", text));
        return;
      end
      reset_after_name   = words[0];
      reset_after_cycles = value;
    endfunction

    // -------------------------------------------------------------------------
    // Case loading
    // -------------------------------------------------------------------------
    function bit read_lines(string name, ref string lines[$], ref int numbers[$]);
      int    fd;
      int    count;
      string text;
      fd = $fopen({case_dir, "/", name}, "r");
      if (fd == 0) begin
        fail($sformatf("case file %s/%s cannot be opened", case_dir, name));
        return 0;
      end
      count = 0;
      while (!$feof(
          fd
      )) begin
        text = "";
        if ($fgets(text, fd) == 0) break;
        count++;
        lines.push_back(text);
        numbers.push_back(count);
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit parse_hex(string file, int line, string word, int width,
                           output logic [511:0] value);
      value = '0;
      if (!is_hex(word) || hex_bits(word) > ((width + 3) / 4) * 4) begin
        fail($sformatf("%s line %0d: '%s' is not a %0d-bit hex value", file, line, word, width));
        return 0;
      end
      void'($sscanf(word, "%h", value));
      if (width < 512 && (value >> width) != 0) begin
        fail($sformatf("%s line %0d: '%s' exceeds %0d bits", file, line, word, width));
        return 0;
      end
      return 1;
    endfunction

    function bit parse_decimal(string file, int line, string word, output longint value);
      value = 0;
      if (!is_decimal(word)) begin
        fail($sformatf("%s line %0d: '%s' is not a decimal number", file, line, word));
        return 0;
      end
      value = word.atoi();
      return 1;
    endfunction

    function void load_config();
      string lines[$];
      int numbers[$];
      string_q_t words;
      longint value;
      string text;
      if (!read_lines("config.txt", lines, numbers)) return;
      foreach (lines[i]) begin
        words = split_words(lines[i]);
        if (words.size() == 0) continue;
        if (words.size() < 2) begin
          fail($sformatf("config.txt line %0d: key without value", numbers[i]));
          continue;
        end
        if (words[0] == "cycles") begin
          load_span(numbers[i], words);
          continue;
        end
        text = words[1];
        for (int w = 2; w < words.size(); w++) text = {text, " ", words[w]};
        settings[words[0]] = text;
      end

      if (!settings.exists("build")) fail("config.txt: no build");
      else check_build(settings["build"]);
      config_vectors = config_number("vectors", -1);
      config_records = config_number("records", -1);
      if (config_vectors < 0) fail("config.txt: no vectors");
      if (config_records < 0) fail("config.txt: no records");
      check_latency = config_number("check_latency", 0) != 0;
      min_rate_num  = config_number("min_rate_num", 0);
      min_rate_den  = config_number("min_rate_den", 1);
      if (timeout <= 0) timeout = config_number("timeout", DEFAULT_TIMEOUT);
      if (reset_at < 0) reset_at = config_number("reset_at", -1);
      config_latency = config_number("latency", -1);
      if (config_latency <= 0) fail("config.txt: no latency");
      if (settings.exists("ignored_lanes")) begin
        if (settings["ignored_lanes"] == "random") fill_random = 1;
        else if (settings["ignored_lanes"] == "unknown") fill_unknown = 1;
        else if (settings["ignored_lanes"] != "zero")
          fail($sformatf(
               "config.txt: ignored_lanes '%s' is not zero, random or unknown",
               settings["ignored_lanes"]));
      end
      if (settings.exists("sink_stall")) load_stalls(settings["sink_stall"]);
      if (settings.exists("reset_after") && reset_at < 0) load_reset_after(settings["reset_after"]);
      if (settings.exists("deposit")) load_deposits(settings["deposit"]);
      foreach (settings[key]) begin
        if (key != "build" && key != "vectors" && key != "records" && key != "check_latency" &&
            key != "min_rate_num" && key != "min_rate_den" && key != "timeout" &&
            key != "reset_at" && key != "sink_stall" && key != "reset_after" &&
            key != "latency" && key != "ignored_lanes" && key != "deposit" &&
            key != "prior_gap_pct")
          $display("tb: config.txt key '%s' ignored", key);
      end
    endfunction

    // cycles PHASE FROM TO MIN MAX: the barrier TO is posted MIN to MAX cycles
    // after FROM, both in phase PHASE
    function void load_span(int line, string_q_t words);
      longint number[3];
      bit ok = words.size() == 6;
      if (ok) begin
        ok &= parse_decimal("config.txt", line, words[1], number[0]);
        ok &= parse_decimal("config.txt", line, words[4], number[1]);
        ok &= parse_decimal("config.txt", line, words[5], number[2]);
      end
      if (!ok || number[1] > number[2]) begin
        fail($sformatf("config.txt line %0d: cycles line not understood", line));
        return;
      end
      span_phase.push_back(int'(number[0]));
      span_from.push_back(words[2]);
      span_to.push_back(words[3]);
      span_min.push_back(number[1]);
      span_max.push_back(number[2]);
    endfunction

    function longint config_number(string key, longint fallback);
      longint value;
      string_q_t words;
      if (!settings.exists(key)) return fallback;
      words = split_words(settings[key]);
      if (words.size() != 1 || !parse_decimal("config.txt", 0, words[0], value)) begin
        fail($sformatf("config.txt: %s '%s' is not a number", key, settings[key]));
        return fallback;
      end
      return value;
    endfunction

    function void check_build(string text);
      string_q_t words = split_words(text);
      longint given[5];
      longint built[5];
      bit same;
      built = '{NSS_MAX, K_MAX, TONES, LLR_W, NRX_MAX};
      if (words.size() == 1 && words[0] == "default") given = '{4, 16, 2048, 8, 8};
      else if (words.size() == 1 && words[0] == "reduced") given = '{2, 4, 128, 8, 8};
      else if (words.size() == 6 && words[0] == "custom") begin
        for (int i = 0; i < 5; i++) void'(parse_decimal("config.txt", 0, words[i+1], given[i]));
      end else begin
        fail($sformatf("config.txt: build '%s' not understood", text));
        return;
      end
      same = 1;
      foreach (given[i]) same &= given[i] == built[i];
      if (!same)
        fail($sformatf(
             "case needs build %s (%0d %0d %0d %0d %0d), testbench built with %0d %0d %0d %0d %0d",
             text,
             given[0],
             given[1],
             given[2],
             given[3],
             given[4],
             NSS_MAX,
             K_MAX,
             TONES,
             LLR_W,
             NRX_MAX
             ));
    endfunction

    function void load_stream(string name, ref dmd_cmd script[$], output int beats,
                              input int user_w, input int data_w);
      string lines[$];
      int numbers[$];
      string_q_t words;
      logic [511:0] value;
      longint number;
      beats = 0;
      if (!read_lines(name, lines, numbers)) return;
      foreach (lines[i]) begin
        dmd_cmd cmd;
        words = split_words(lines[i]);
        if (words.size() == 0) continue;
        cmd = new();
        cmd.line = numbers[i];
        if ((words.size() == 3 || words.size() == 4) && words[0] != "P") begin
          cmd.kind  = CMD_BEAT;
          cmd.lanes = -1;
          if (!parse_hex(name, cmd.line, words[0], user_w, value)) continue;
          cmd.user = value[VEC_USER_W-1:0];
          if (words[1] != "0" && words[1] != "1") begin
            fail($sformatf("%s line %0d: tlast '%s' is not 0 or 1", name, cmd.line, words[1]));
            continue;
          end
          cmd.last = words[1] == "1";
          if (!parse_hex(name, cmd.line, words[2], data_w, value)) continue;
          cmd.data = value[CMD_DATA_W-1:0];

          // Antenna count of the beat: only its lanes may carry data
          if (words.size() == 4 && name == "prior.txt") begin
            fail($sformatf("prior.txt line %0d: a prior beat has no antenna count", cmd.line));
            continue;
          end
          if (words.size() == 4) begin
            if (!parse_decimal(name, cmd.line, words[3], number)) continue;
            if (number < 1 || number > NRX_MAX) begin
              fail($sformatf(
                   "%s line %0d: %0d lanes, NRX_MAX is %0d", name, cmd.line, number, NRX_MAX));
              continue;
            end
            cmd.lanes = int'(number);
            if (number < NRX_MAX && (value >> (number * LANE_W)) != 0) begin
              fail($sformatf("%s line %0d: data above lane %0d", name, cmd.line, number - 1));
              continue;
            end
          end
          beats++;
        end else if (words.size() == 1 && words[0] == "reset") begin
          cmd.kind = CMD_RESET;
        end else if (words.size() == 2 && words[0] == "G") begin
          cmd.kind = CMD_GAP;
          if (!parse_decimal(name, cmd.line, words[1], number)) continue;
          cmd.count = number;
        end else if (words.size() == 2 && words[0] == "P" && words[1] == "credit") begin
          // The wait ends in the first cycle with a free credit
          cmd.kind = CMD_PACE;
          cmd.count = -1;
          cmd.count_max = -1;
          pace_lines++;
        end else if ((words.size() == 2 || words.size() == 3) && words[0] == "P") begin
          cmd.kind = CMD_PACE;
          if (!parse_decimal(name, cmd.line, words[1], number)) continue;
          cmd.count = number;
          cmd.count_max = number;
          if (words.size() == 3) begin
            if (!parse_decimal(name, cmd.line, words[2], number)) continue;
            cmd.count_max = number;
          end
          pace_lines++;
        end else if (words.size() == 2 && words[0] == "A") begin
          cmd.kind = CMD_WAIT;
          cmd.name = words[1];
        end else if (words.size() == 2 && words[0] == "B") begin
          cmd.kind = CMD_POST;
          cmd.name = words[1];
        end else begin
          fail($sformatf("%s line %0d: '%s' not understood", name, cmd.line, lines[i]));
          continue;
        end
        script.push_back(cmd);
      end
    endfunction

    function void load_apb(ref dmd_cmd script[$]);
      string lines[$];
      int numbers[$];
      string_q_t words;
      logic [511:0] value;
      longint number;
      bit ok;
      if (!read_lines("apb.txt", lines, numbers)) return;
      foreach (lines[i]) begin
        dmd_cmd cmd;
        words = split_words(lines[i]);
        if (words.size() == 0) continue;
        cmd = new();
        cmd.line = numbers[i];
        cmd.mask = '1;
        ok = 1;
        if ((words[0] == "W" || words[0] == "E") && words.size() >= 3 && words.size() <= 5) begin
          cmd.kind = words[0] == "W" ? CMD_WRITE : CMD_WRITE_ERR;
          ok &= parse_hex("apb.txt", cmd.line, words[1], 12, value);
          cmd.addr = value[11:0];
          ok &= parse_hex("apb.txt", cmd.line, words[2], 32, value);
          cmd.value = value[31:0];
          // optional strobes and protection
          if (words.size() >= 4) begin
            ok &= parse_hex("apb.txt", cmd.line, words[3], 4, value);
            cmd.strb = value[3:0];
          end
          if (words.size() == 5) begin
            ok &= parse_hex("apb.txt", cmd.line, words[4], 3, value);
            cmd.prot = value[2:0];
          end
        end else if (words[0] == "I" && words.size() == 2) begin
          cmd.kind = CMD_IRQ;
          ok &= parse_hex("apb.txt", cmd.line, words[1], 1, value);
          cmd.value = value[31:0];
        end else if ((words[0] == "R" || words[0] == "P" || words[0] == "F") && words.size() == 4) begin
          cmd.kind = words[0] == "R" ? CMD_READ : words[0] == "P" ? CMD_POLL : CMD_READ_ERR;
          ok &= parse_hex("apb.txt", cmd.line, words[1], 12, value);
          cmd.addr = value[11:0];
          ok &= parse_hex("apb.txt", cmd.line, words[2], 32, value);
          cmd.value = value[31:0];
          ok &= parse_hex("apb.txt", cmd.line, words[3], 32, value);
          cmd.mask = value[31:0];
        end else if (words[0] == "D" && words.size() == 2) begin
          cmd.kind = CMD_DELAY;
          ok &= parse_decimal("apb.txt", cmd.line, words[1], number);
          cmd.count = number;
        end else if (words[0] == "B" && words.size() == 2) begin
          cmd.kind = CMD_POST;
          cmd.name = words[1];
        end else if (words[0] == "A" && words.size() == 2) begin
          cmd.kind = CMD_WAIT;
          cmd.name = words[1];
        end else if (words[0] == "C" && words.size() == 3) begin
          cmd.kind = CMD_COUNT;
          if (words[1] == "CHAN") cmd.stream = STREAM_CHAN;
          else if (words[1] == "VEC") cmd.stream = STREAM_VEC;
          else if (words[1] == "REC") cmd.stream = STREAM_REC;
          else begin
            fail($sformatf("apb.txt line %0d: stream '%s' not understood", cmd.line, words[1]));
            ok = 0;
          end
          ok &= parse_decimal("apb.txt", cmd.line, words[2], number);
          cmd.count = number;
        end else if (words[0] == "reset" && words.size() == 1) begin
          cmd.kind = CMD_RESET;
        end else begin
          fail($sformatf("apb.txt line %0d: '%s' not understood", cmd.line, lines[i]));
          ok = 0;
        end
        if (ok) script.push_back(cmd);
      end
    endfunction

    // One line per vector: - PRIOR clear, or T, K, M or N and the late beats
    // dropped after it
    function void load_pairing();
      string lines[$];
      int numbers[$];
      string_q_t words;
      longint number;
      pairing_first.push_back(0);
      if (!read_lines("pairing.txt", lines, numbers)) return;
      foreach (lines[i]) begin
        words = split_words(lines[i]);
        if (words.size() == 0) continue;
        if (words.size() == 1 && words[0] == "reset") begin
          pairing_first.push_back(pairing.size());
          continue;
        end
        if (words.size() == 1 && words[0] == "-") begin
          pairing.push_back(words[0]);
        end else if (words.size() == 2 &&
                     (words[0] == "T" || words[0] == "K" || words[0] == "M" || words[0] == "N") &&
                     parse_decimal("pairing.txt", numbers[i], words[1], number)) begin
          pairing.push_back($sformatf("%s %0d", words[0], number));
        end else begin
          fail($sformatf("pairing.txt line %0d: '%s' not understood", numbers[i], lines[i]));
        end
      end
    endfunction

    function void load_expect();
      string lines[$];
      int numbers[$];
      string_q_t words;
      logic [511:0] value;
      rec_beat_t beat;
      phase_first.push_back(0);
      phase_size.push_back(0);
      if (!read_lines("expect.txt", lines, numbers)) return;
      foreach (lines[i]) begin
        words = split_words(lines[i]);
        if (words.size() == 0) continue;
        if (words.size() == 1 && words[0] == "reset") begin
          phase_first.push_back(expected.size());
          phase_size.push_back(0);
          continue;
        end
        if (words.size() != 3 || (words[1] != "0" && words[1] != "1")) begin
          fail($sformatf("expect.txt line %0d: '%s' not understood", numbers[i], lines[i]));
          continue;
        end
        if (!parse_hex("expect.txt", numbers[i], words[0], REC_USER_W, value)) continue;
        beat.user = value[REC_USER_W-1:0];
        beat.last = words[1] == "1";
        if (!parse_hex("expect.txt", numbers[i], words[2], REC_DATA_W, value)) continue;
        beat.data = value[REC_DATA_W-1:0];
        expected.push_back(beat);
        phase_size[phase_size.size()-1]++;
      end
    endfunction

    function void load();
      int chan_beats;
      int prior_beats;
      seed = 1;
      sink_ready_percent = 100;
      src_gap_percent = 0;
      timeout = 0;
      reset_at = -1;
      if (!$value$plusargs("case=%s", case_dir)) begin
        fail("no +case=DIR given");
        return;
      end
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("sink_ready_pct=%d", sink_ready_percent));
      void'($value$plusargs("src_gap_pct=%d", src_gap_percent));
      prior_gap_percent = -1;
      void'($value$plusargs("prior_gap_pct=%d", prior_gap_percent));
      void'($value$plusargs("watchdog=%d", timeout));
      void'($value$plusargs("reset_at=%d", reset_at));
      trace = $test$plusargs("trace");

      host  = new(this, apb_vif);
      chan  = new(this, chan_vif, STREAM_CHAN, "chan.txt", seed * 3 + 1, src_gap_percent);
      vec   = new(this, vec_vif, STREAM_VEC, "vec.txt", seed * 3 + 2, src_gap_percent);
      sink  = new(this, rec_vif, seed * 3 + 3, sink_ready_percent);

      load_config();

      // Prior beats keep their own gaps: the plusarg, else the case, else the
      // gaps of the other sources
      if (prior_gap_percent < 0)
        prior_gap_percent = int'(config_number("prior_gap_pct", src_gap_percent));
      prior = new(this, prior_vif, STREAM_PRIOR, "prior.txt", seed * 3 + 4, prior_gap_percent);
      chan.fill_random  = fill_random;
      vec.fill_random   = fill_random;
      chan.fill_unknown = fill_unknown;
      vec.fill_unknown  = fill_unknown;
      load_apb(host.script);
      load_stream("chan.txt", chan.script, chan_beats, CHAN_USER_W, CHAN_DATA_W);
      load_stream("vec.txt", vec.script, vec_beats, VEC_USER_W, VEC_DATA_W);
      load_stream("prior.txt", prior.script, prior_beats, PRIOR_USER_W, PRIOR_DATA_W);
      load_pairing();
      load_expect();
      if (config_vectors >= 0 && vec_beats != config_vectors)
        fail($sformatf("vec.txt holds %0d vectors, config.txt says %0d", vec_beats, config_vectors
             ));
      if (config_records >= 0 && expected.size() != config_records)
        fail($sformatf(
             "expect.txt holds %0d records, config.txt says %0d", expected.size(), config_records));
      if (pairing.size() != vec_beats)
        fail($sformatf("pairing.txt holds %0d vectors, vec.txt %0d", pairing.size(), vec_beats));
      $display("tb: case %s, seed %0d, sink ready %0d%%, source gaps %0d%%, prior gaps %0d%%, %s%s",
               case_dir, seed, sink_ready_percent, src_gap_percent, prior_gap_percent,
               $sformatf("watchdog %0d", timeout),
               reset_at >= 0 ? $sformatf(", reset at cycle %0d", reset_at) : "");
      $display("tb: %0d APB lines, %0d channel beats, %0d vectors, %0d prior beats, %s",
               host.script.size(), chan_beats, vec_beats, prior_beats,
               $sformatf("%0d records in %0d phase(s)", expected.size(), phase_first.size()));
    endfunction

    // -------------------------------------------------------------------------
    // Events from the models
    // -------------------------------------------------------------------------
    function void note_internal_read(logic [11:0] addr, logic [31:0] rdata, logic slverr);
      logic [31:0] build_value;
      build_value = {4'(LLR_W), 12'(TONES), 3'b000, 5'(K_MAX), 4'(NRX_MAX), 1'b0, 3'(NSS_MAX)};
      if (slverr !== 1'b0) fail($sformatf("read of %03h: PSLVERR %b", addr, slverr));
      case (addr)
        ADDR_ID:
        if (rdata !== ID_VALUE) fail($sformatf("ID reads %08h, expected %08h", rdata, ID_VALUE));
        ADDR_LATENCY: begin
          latency_read = 1;
          latency_register = int'(rdata[7:0]);
          if (rdata !== 32'(LATENCY))
            fail($sformatf("LATENCY reads %08h, build constant is %0d", rdata, LATENCY));
          if (config_latency >= 0 && rdata !== 32'(config_latency))
            fail($sformatf("LATENCY reads %08h, the case expects %0d", rdata, config_latency));
        end
        ADDR_BUILD:
        if (rdata !== build_value)
          fail($sformatf("BUILD reads %08h, expected %08h", rdata, build_value));
        default: ;
      endcase
    endfunction

    function void note_accept(stream_e stream, int line);
      if (trace) $display("tb: cycle %0d %s line %0d accepted", cycle, stream.name(), line);
      phase_count[stream]++;
      total_count[stream]++;
      if (stream == STREAM_PRIOR) prior_accept_edges.push_back(cycle);
      if (stream == STREAM_VEC) begin
        note_pairing();
        check_credit();
        foreach (stalls[i])
        if (stalls[i].started && cycle >= stalls[i].first && cycle <= stalls[i].last)
          stalls[i].accepted++;
        accept_edges.push_back(cycle);
        if (phase_vectors == 0) first_accept = cycle;
        last_accept = cycle;
        phase_vectors++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Prior stream
    // -------------------------------------------------------------------------
    // Cycle from which beat INDEX is at the head of the FIFO: two cycles
    // after its acceptance, and after the beat ahead of it has left
    function longint head_from(int index);
      longint head = prior_accept_edges[index] + PRIOR_TAKE_CYCLES;
      if (index > 0 && prior_leave_edges[index-1] >= head) head = prior_leave_edges[index-1] + 1;
      return head;
    endfunction

    // A late beat leaves in the first cycle in which it is at the head, so
    // its cycle is known once it has been accepted. A beat never turns late
    // while it waits at the head.
    function void resolve_drops();
      while (drops_pending > 0 && prior_leave_edges.size() < prior_accept_edges.size()) begin
        prior_leave_edges.push_back(head_from(prior_leave_edges.size()));
        drops_pending--;
        prior_drops++;
      end
    endfunction

    // The vector accepted in this cycle meets the beat at the head (T, K or
    // M), which leaves unless it is refused, or expires because no beat can
    // be taken (N). A late beat listed for an earlier vector may leave in the
    // cycle of the expiry, so the drops are resolved first. The late beats
    // listed after the vector follow.
    function void note_pairing();
      int index = pairing_first[phase] + int'(phase_vectors);
      int next_first = phase + 1 < pairing_first.size() ? pairing_first[phase+1] : pairing.size();
      int beat;
      string_q_t words;
      longint head;
      if (index >= next_first) begin
        fail($sformatf("vector %0d of phase %0d has no pairing line", phase_vectors, phase));
        return;
      end
      words = split_words(pairing[index]);
      if (words[0] == "-") return;
      resolve_drops();
      beat = prior_leave_edges.size();
      head = drops_pending == 0 && beat < prior_accept_edges.size() ? head_from(beat) : -1;
      if (words[0] == "N") begin
        if (head >= 0 && head <= cycle)
          fail($sformatf(
               "vector %0d of phase %0d expired in cycle %0d with prior beat %0d at the head since %0d",
               phase_vectors,
               phase,
               cycle,
               beat,
               head
               ));
      end else begin
        prior_head_checks++;
        if (head < 0)
          fail($sformatf(
               "vector %0d of phase %0d meets prior beat %0d in cycle %0d, which was not accepted",
               phase_vectors,
               phase,
               beat + drops_pending,
               cycle
               ));
        else if (head > cycle)
          fail($sformatf(
               "vector %0d of phase %0d meets prior beat %0d in cycle %0d, at the head from cycle %0d",
               phase_vectors,
               phase,
               beat,
               cycle,
               head
               ));
        if (words[0] != "K") prior_leave_edges.push_back(cycle);
      end
      drops_pending += words[1].atoi();
      resolve_drops();
    endfunction

    // prior_tready in this cycle is high exactly when the beats accepted up
    // to the cycle before, less those that left the FIFO before that, are
    // fewer than the FIFO's four
    function void check_prior_ready();
      longint last = cycle - 1;
      longint held;
      bit ready;
      resolve_drops();
      while (leaves_before < prior_leave_edges.size() && prior_leave_edges[leaves_before] < last)
        leaves_before++;
      held = prior_accept_edges.size() - leaves_before;
      ready = prior_vif.tready === 1'b1;
      if (prior_vif.tready !== 1'b0 && prior_vif.tready !== 1'b1) begin
        fail($sformatf("prior_tready is %b", prior_vif.tready));
        return;
      end
      prior_ready_checks++;
      if (held >= PRIOR_FIFO_BEATS && ready)
        fail($sformatf("prior_tready high with %0d beats held", held));
      else if (held < PRIOR_FIFO_BEATS && !ready)
        fail($sformatf("prior_tready low with %0d beats held", held));
    endfunction

    // -------------------------------------------------------------------------
    // Record offers and credits
    // -------------------------------------------------------------------------
    // A record is written into the output buffer LATENCY - 1 cycles after its
    // vector is accepted, whatever the sink does, and the oldest record is
    // offered in every cycle from then on. A record is therefore first valid
    // LATENCY cycles after its acceptance or in the cycle after the record
    // ahead of it leaves, whichever is later.
    function void check_offer(bit valid, bit first);
      int index = phase_records;
      longint due;
      bit queued;
      if (index >= accept_edges.size()) begin
        if (first)
          fail($sformatf(
               "record %0d (phase %0d index %0d) valid before its vector was accepted",
               total_count[STREAM_REC],
               phase,
               index
               ));
        return;
      end
      due = accept_edges[index] + config_latency;
      queued = index > 0 && leave_edges[index - 1] + 1 > due;
      if (queued) due = leave_edges[index - 1] + 1;

      if (first && cycle < due)
        fail($sformatf(
             "record %0d (phase %0d index %0d): valid in cycle %0d, expected first in cycle %0d",
             total_count[STREAM_REC],
             phase,
             index,
             cycle,
             due
             ));
      if (first && cycle > due)
        $display("tb: record %0d (phase %0d index %0d) first valid in cycle %0d, expected %0d",
                 total_count[STREAM_REC], phase, index, cycle, due);
      if (cycle == due) begin
        if (queued) offers_queued++;
        else offers_fixed++;
        if (!valid)
          fail($sformatf(
               "record %0d (phase %0d index %0d): not valid in cycle %0d (accepted in %0d, %s)",
               total_count[STREAM_REC],
               phase,
               index,
               due,
               accept_edges[index],
               queued ? $sformatf("record ahead left in %0d", leave_edges[index - 1]) :
                        "buffer otherwise empty"
               ));
      end
    endfunction

    // The output buffer has LATENCY + 4 credits. Each accepted vector takes
    // one, and it can be taken again from the second cycle after its record
    // leaves.
    function void check_credit();
      longint taken;
      while (credits_back < leave_edges.size() && leave_edges[credits_back] <= cycle - 2)
        credits_back++;
      taken = phase_vectors - credits_back;
      credit_checks++;
      if (taken + 1 > credits_peak) credits_peak = taken + 1;
      if (taken >= config_latency + 4)
        fail($sformatf(
             "vector accepted with %0d credits taken, the output buffer has %0d",
             taken,
             config_latency + 4
             ));
    endfunction

    // Late side, for a vector whose wait only a credit can end
    function bit credit_free();
      while (credits_back < leave_edges.size() && leave_edges[credits_back] <= cycle - 2)
        credits_back++;
      return phase_vectors - credits_back < config_latency + 4;
    endfunction

    function void note_record(rec_beat_t beat, longint valid_edge);
      int index = phase_records;
      int expected_count = phase < phase_size.size() ? phase_size[phase] : 0;
      longint latency;
      if (trace)
        $display("tb: cycle %0d record %0d phase %0d", cycle, total_count[STREAM_REC], phase);
      phase_records++;
      phase_count[STREAM_REC]++;
      total_count[STREAM_REC]++;
      leave_edges.push_back(cycle);

      // Latency from the vector's acceptance to the record's first valid edge
      if (index < accept_edges.size()) begin
        latency = valid_edge - accept_edges[index];
        if (latency < latency_min || latency_min < 0) latency_min = latency;
        if (latency > latency_max) latency_max = latency;

        // The offer check times a record behind a stall
        if (check_latency && sink_ready_percent >= 100 && behind_stall(accept_edges[index])) begin
          latency_backlog++;
        end else if (check_latency && sink_ready_percent >= 100) begin
          latency_checked++;
          if (!latency_read) fail("latency not checked: LATENCY register was not read");
          else if (latency != latency_register)
            fail($sformatf(
                 "record %0d (phase %0d index %0d): latency %0d, LATENCY register %0d",
                 total_count[STREAM_REC] - 1,
                 phase,
                 index,
                 latency,
                 latency_register
                 ));
        end
      end else begin
        fail($sformatf(
             "record %0d (phase %0d index %0d) has no accepted vector",
             total_count[STREAM_REC] - 1,
             phase,
             index
             ));
      end

      if (index >= expected_count) begin
        records_failed++;
        $error("[cycle %0d] record %0d (phase %0d index %0d): unexpected, %s", cycle,
               total_count[STREAM_REC] - 1, phase, index,
               $sformatf("seen tuser %h tlast %b tdata %h", beat.user, beat.last, beat.data));
        return;
      end
      compare(beat, expected[phase_first[phase]+index], index);
    endfunction

    function void compare(rec_beat_t seen, rec_beat_t want, int index);
      localparam int STATUS_LSB = CTX_W + TONE_W + GEN_W;
      localparam int COUNTS_LSB = STATUS_LSB + STATUS_W;
      localparam int BIN_LSB = COUNTS_LSB + 3 * STAT_W;
      string fields;
      if (seen === want) begin
        records_passed++;
        return;
      end
      records_failed++;
      fields = "";
      if (seen.user[STATUS_LSB-1:0] !== want.user[STATUS_LSB-1:0]) fields = {fields, " tag"};
      if (seen.user[COUNTS_LSB-1:STATUS_LSB] !== want.user[COUNTS_LSB-1:STATUS_LSB])
        fields = {fields, " status"};
      if (seen.user[BIN_LSB-1:COUNTS_LSB] !== want.user[BIN_LSB-1:COUNTS_LSB])
        fields = {fields, " counts"};
      if (seen.user[REC_USER_W-1:BIN_LSB] !== want.user[REC_USER_W-1:BIN_LSB])
        fields = {fields, " bin"};
      if (seen.last !== want.last) fields = {fields, " tlast"};
      if (seen.data !== want.data) fields = {fields, " tdata"};
      $error("[cycle %0d] record %0d (phase %0d index %0d) differs in%s\n%s\n%s", cycle,
             total_count[STREAM_REC] - 1, phase, index, fields,
             $sformatf("  expected tuser %h tlast %b tdata %h", want.user, want.last, want.data),
             $sformatf("  seen     tuser %h tlast %b tdata %h", seen.user, seen.last, seen.data));
    endfunction

    // -------------------------------------------------------------------------
    // Phase bookkeeping
    // -------------------------------------------------------------------------
    function void close_phase(bit cut);
      int expected_count = phase < phase_size.size() ? phase_size[phase] : 0;
      phase_cut.push_back(cut);

      // Records still in flight at a reset are lost, so a cut phase needs
      // only a prefix of its expected records
      if (!cut && phase_records < expected_count) begin
        records_failed += expected_count - phase_records;
        fail($sformatf(
             "phase %0d: %0d of %0d expected records never arrived",
             phase,
             expected_count - phase_records,
             expected_count
             ));
      end
      if (cut)
        $display(
            "tb: phase %0d cut by reset after %0d of %0d records, %0d vectors accepted",
            phase,
            phase_records,
            expected_count,
            phase_vectors
        );
      check_rate(cut);
    endfunction

    function void check_rate(bit cut);
      longint span;
      if (phase_vectors == 0) return;
      span = last_accept - first_accept + 1;
      $display("tb: phase %0d: %0d vectors accepted in %0d cycles (%0.4f per cycle)", phase,
               phase_vectors, span, real'(phase_vectors) / real'(span));
      if (min_rate_num <= 0) return;
      if (cut || !pace_checks_on()) begin
        $display("tb: rate not checked in phase %0d (reset cut, sink stall or source gaps)", phase);
        return;
      end
      if (phase_vectors * min_rate_den < min_rate_num * span)
        fail($sformatf(
             "phase %0d: rate %0d/%0d below the target %0d/%0d",
             phase,
             phase_vectors,
             span,
             min_rate_num,
             min_rate_den
             ));
    endfunction

    function void open_phase();
      phase_records = 0;
      phase_vectors = 0;
      accept_edges.delete();
      leave_edges.delete();
      credits_back = 0;
      prior_accept_edges.delete();
      prior_leave_edges.delete();
      leaves_before = 0;
      drops_pending = 0;
      barriers.delete();
      foreach (phase_count[i]) phase_count[i] = 0;
    endfunction

    function void begin_reset();
      bit cut = !(markers_reached() && phase_complete());
      resets++;
      cut_stalls();
      host.abort();
      chan.abort();
      vec.abort();
      prior.abort();
      sink.clear();
      close_phase(cut);
      phase++;
      open_phase();
    endfunction

    // A stream without a reset line ends its part of the case at the first one
    function bit markers_reached();
      bit any = host.at_marker || chan.at_marker || vec.at_marker || prior.at_marker;
      return any && (host.at_marker || host.finished()) && (chan.at_marker || chan.finished()) &&
          (vec.at_marker || vec.finished()) && (prior.at_marker || prior.finished());
    endfunction

    function bit all_finished();
      return host.finished() && chan.finished() && vec.finished() && prior.finished();
    endfunction

    function bit phase_complete();
      int expected_count = phase < phase_size.size() ? phase_size[phase] : 0;
      return phase_records >= expected_count;
    endfunction

    // The ports that must be quiet while the logic behind them is in reset
    function void check_reset_outputs(string when);
      if (chan_vif.tready !== 1'b0) fail($sformatf("chan_tready is %b %s", chan_vif.tready, when));
      if (vec_vif.tready !== 1'b0) fail($sformatf("vec_tready is %b %s", vec_vif.tready, when));
      if (prior_vif.tready !== 1'b0)
        fail($sformatf("prior_tready is %b %s", prior_vif.tready, when));
      if (apb_vif.pready !== 1'b0) fail($sformatf("apb_pready is %b %s", apb_vif.pready, when));
      if (rec_vif.tvalid !== 1'b0) fail($sformatf("rec_tvalid is %b %s", rec_vif.tvalid, when));
      if (sys.irq !== 1'b0) fail($sformatf("irq is %b %s", sys.irq, when));
    endfunction

    // -------------------------------------------------------------------------
    // One rising edge
    // -------------------------------------------------------------------------
    function void step();
      bit rst_n;
      cycle++;
      rst_n = sys.rst_n === 1'b1;

      // Reset release and the window in which the ports must stay quiet
      if (!rst_n) begin
        if (release_edge > RESET_WINDOW_EDGES) begin
          begin_reset();
        end
        release_edge = 0;
      end else if (release_edge < 1_000_000) begin
        release_edge++;
      end
      if (in_reset_window()) begin
        check_reset_outputs(release_edge == 0 ? "while rst_n is low" : $sformatf(
                            "on edge %0d after reset release", release_edge));
      end

      // Models
      if (rst_n && !in_reset_window()) check_prior_ready();
      sink.step();
      if (release_edge == 1) begin
        host.start(resets == 0);
        chan.start();
        vec.start();
        prior.start();
      end else if (rst_n) begin
        host.step();
        chan.step();
        vec.step();
        prior.step();
      end

      // A reset a given number of cycles after a barrier
      if (reset_after_name != "" && !reset_after_armed && posted(reset_after_name)) begin
        reset_after_armed = 1;
        reset_at = cycle + reset_after_cycles;
      end

      // Reset requests: a fixed cycle first, then quiet resets at markers
      if (reset_low > 0) begin
        reset_low--;
        if (reset_low == 0) rst_n_drive = 1;
      end else if (rst_n && !in_reset_window()) begin
        if (reset_at >= 0 && !reset_at_done) begin
          if (cycle >= reset_at) begin
            reset_at_done = 1;
            request_reset();
          end
        end else if (markers_reached() && phase_complete()) begin
          quiet++;
          if (quiet >= QUIET_RESET_EDGES) request_reset();
        end else begin
          quiet = 0;
        end
      end

      // End of the run
      if (rst_n && !in_reset_window() && all_finished() && phase_complete() &&
          (reset_at < 0 || reset_at_done)) begin
        if (!draining) $display("tb: stimulus done at cycle %0d, draining", cycle);
        draining = 1;
        drain++;
        if (drain >= DRAIN_EDGES) finished = 1;
      end else begin
        draining = 0;
        drain = 0;
      end

      if (cycle >= timeout && !finished) begin
        fail($sformatf(
             "watchdog expired after %0d cycles: at %s, %s, %s, %s, %0d of %0d records in phase %0d",
             cycle,
             host.where(),
             chan.where(),
             vec.where(),
             prior.where(),
             phase_records,
             phase < phase_size.size() ? phase_size[phase] : 0,
             phase
             ));
        finished = 1;
      end
    endfunction

    function void request_reset();
      quiet = 0;
      reset_low = RESET_LOW_EDGES;
      rst_n_drive = 0;
      $display("tb: reset requested at cycle %0d", cycle);
    endfunction

    function void init();
      cycle = 0;
      release_edge = 0;
      rst_n_drive = 0;
      reset_low = RESET_LOW_EDGES;
      latency_min = -1;
      latency_max = -1;
      phase = 0;
      open_phase();
      host.drive_idle();
      chan.drive_idle();
      vec.drive_idle();
      prior.drive_idle();
      sink.tready = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Final checks and summary
    // -------------------------------------------------------------------------
    // A check whose phase ran to its end must find both barriers
    function void check_spans();
      string  label;
      string  from_key;
      string  to_key;
      string  missing;
      longint span;
      foreach (span_from[i]) begin
        label = $sformatf("phase %0d %s to %s", span_phase[i], span_from[i], span_to[i]);
        from_key = $sformatf("%0d:%s", span_phase[i], span_from[i]);
        to_key = $sformatf("%0d:%s", span_phase[i], span_to[i]);
        if (span_phase[i] < phase_cut.size() && phase_cut[span_phase[i]]) begin
          $display("tb: cycles %s not checked (phase cut by reset)", label);
          continue;
        end
        if (!pace_checks_on()) begin
          $display("tb: cycles %s not checked (sink stalls or source gaps)", label);
          continue;
        end
        missing = !barrier_cycle.exists(from_key) ? span_from[i] :
            !barrier_cycle.exists(to_key) ? span_to[i] : "";
        if (missing != "") begin
          fail($sformatf("cycles %s cannot be checked: %s was never posted", label, missing));
          continue;
        end
        span = barrier_cycle[to_key] - barrier_cycle[from_key];
        $display("tb: cycles %s: %0d (expected %0d to %0d)", label, span, span_min[i], span_max[i]);
        if (span < span_min[i] || span > span_max[i])
          fail($sformatf(
               "cycles %s: %0d, expected %0d to %0d", label, span, span_min[i], span_max[i]));
      end
    endfunction

    function void report();
      bit any_cut;
      close_phase(0);
      check_spans();
      foreach (phase_cut[i]) any_cut |= phase_cut[i];
      if (!any_cut && cycle < timeout) begin
        if (config_records >= 0 && total_count[STREAM_REC] != config_records)
          fail($sformatf(
               "%0d records seen, config.txt says %0d", total_count[STREAM_REC], config_records));
        if (config_vectors >= 0 && total_count[STREAM_VEC] != config_vectors)
          fail($sformatf(
               "%0d vectors accepted, config.txt says %0d", total_count[STREAM_VEC], config_vectors
               ));
      end
      if (check_latency && sink_ready_percent >= 100 && total_count[STREAM_REC] > 0 &&
          latency_checked == 0)
        fail("latency check enabled but no record was measured");
      foreach (stalls[i]) begin
        if (!stalls[i].started)
          fail($sformatf("sink stall %s never started: barrier not posted", stalls[i].name));
        else if (stalls[i].accepted != stalls[i].vectors)
          fail($sformatf(
               "sink stall %s (cycles %0d to %0d): %0d vectors accepted, expected %0d",
               stalls[i].name,
               stalls[i].first,
               stalls[i].last,
               stalls[i].accepted,
               stalls[i].vectors
               ));
        else
          $display(
              "tb: sink stall %s: %0d vectors accepted while stalled",
              stalls[i].name,
              stalls[i].accepted
          );
      end
      if (reset_after_name != "" && !reset_after_armed)
        fail($sformatf("reset_after barrier %s never posted", reset_after_name));
      foreach (deposits[i])
      if (!deposits[i].done) fail($sformatf("deposit at barrier %s never made", deposits[i].name));
      if (pace_lines > 0 && pace_checks_on() && pace_checked == 0)
        fail("wait lines given but no beat wait was checked");
      $display("tb: %0d cycles, %0d channel beats, %0d vectors, %0d records, %0d reset(s)", cycle,
               total_count[STREAM_CHAN], total_count[STREAM_VEC], total_count[STREAM_REC], resets);
      $display("tb: latency min %0d max %0d, %0d records checked against LATENCY %0d", latency_min,
               latency_max, latency_checked, latency_register);
      if (latency_backlog > 0)
        $display("tb: %0d records behind a sink stall, exempt from the exact latency",
                 latency_backlog);
      $display("tb: %0d record offers checked, %0d at LATENCY, %0d after the record ahead left",
               offers_fixed + offers_queued, offers_fixed, offers_queued);
      $display("tb: %0d vectors checked for a free credit, at most %0d credits taken",
               credit_checks, credits_peak);
      $display("tb: prior_tready checked in %0d cycles, %0d beats met at the head, %0d dropped late",
               prior_ready_checks, prior_head_checks, prior_drops);
      if (prior_ready_checks == 0 && cycle > QUIET_RESET_EDGES)
        fail("prior_tready was never checked");
      if (total_count[STREAM_REC] > 0 && offers_fixed + offers_queued == 0)
        fail("records seen but no record offer was checked");
      else if (offers_fixed + offers_queued < total_count[STREAM_REC])
        fail($sformatf("%0d records seen, only %0d offers checked", total_count[STREAM_REC],
                       offers_fixed + offers_queued));
      if (total_count[STREAM_VEC] > 0 && credit_checks == 0)
        fail("vectors accepted but no credit was checked");
      if (pace_lines > 0)
        $display("tb: %0d beat waits checked of %0d wait lines", pace_checked, pace_lines);
      $display("tb: %0d check failure(s) outside the record comparison", check_failures);
      $display("%0d passed, %0d failed", records_passed, records_failed);
    endfunction

    function bit failed();
      return check_failures > 0 || records_failed > 0;
    endfunction
  endclass

endpackage
