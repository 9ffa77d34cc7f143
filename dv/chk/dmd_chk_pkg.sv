// =============================================================================
// dmd_chk_pkg.sv : antecedent tallies of the bound checkers
// =============================================================================

// Each checker instance opens its type at time zero and adds its counts at
// the end of the run. The instance that closes its type last prints the
// type's summary, so the order of the final blocks does not matter. An
// instance that never opened, because the run finished at time zero, adds
// nothing.
package dmd_chk_pkg;

  // Expected number of instances with a nonzero count: every instance
  localparam int EVERY = -1;

  // ---------------------------------------------------------------------------
  // One count over the instances of a checker type
  // ---------------------------------------------------------------------------
  class fire_tally;
    string       label;
    int          line;
    int unsigned needed;
    int          expected;
    int unsigned low;
    int unsigned high;
    int unsigned nonzero;
    int unsigned fired;
    int unsigned idle;
    string       first_idle;

    function new(string label, int line);
      this.label = label;
      this.line  = line;
      needed     = 0;
      expected   = EVERY;
      low        = '1;
      high       = 0;
      nonzero    = 0;
      fired      = 0;
      idle       = 0;
      first_idle = "";
    endfunction
  endclass

  class fire_kind;
    string     noun;
    int        open;
    int        instances;
    bit        members[string];
    fire_tally tallies         [$];

    function new(string noun);
      this.noun = noun;
      open      = 0;
      instances = 0;
    endfunction
  endclass

  fire_kind kinds[string];

  // ---------------------------------------------------------------------------
  // Run switches
  // ---------------------------------------------------------------------------
  // A group is required by the plusarg +dmd_require_GROUP. The groups are
  //   fires        antecedents that any traffic reaches
  //   nrx_mix      QR rows at or above NRX and live rows after live rows
  //   forced_rows  nonzero words in QR rows at or above NRX
  //   fire_loads   a column load in the fire cycle of the channel input
  //   held         a complete channel tone waiting for its fire
  function automatic bit fire_required(string group);
    return $test$plusargs({"dmd_require_", group}) != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Instance entry and counts
  // ---------------------------------------------------------------------------
  // noun names the instances in the plural (elements, lines)
  function automatic void fire_open(string kind, string noun, string path);
    if (!kinds.exists(kind)) begin
      kinds[kind] = new(noun);
    end
    kinds[kind].members[path] = 1'b1;
    kinds[kind].open++;
    kinds[kind].instances++;
  endfunction

  function automatic bit fire_member(string kind, string path);
    return kinds.exists(kind) && kinds[kind].members.exists(path);
  endfunction

  // line selects the first or second summary line of the type. A count that
  // an instance requires must be nonzero there, or with expected set, nonzero
  // on exactly that many of the instances that require it.
  function automatic void fire_count(string kind, string path, int line, string label,
                                     int unsigned count, bit required, int expected = EVERY);
    fire_kind  entry;
    fire_tally tally;

    if (!fire_member(kind, path)) begin
      return;
    end
    entry = kinds[kind];
    foreach (entry.tallies[t]) begin
      if (entry.tallies[t].label == label) begin
        tally = entry.tallies[t];
      end
    end
    if (tally == null) begin
      tally = new(label, line);
      entry.tallies.push_back(tally);
    end

    tally.expected = expected;
    if (count < tally.low) begin
      tally.low = count;
    end
    if (count > tally.high) begin
      tally.high = count;
    end
    if (count != 0) begin
      tally.nonzero++;
    end
    if (!required) begin
      return;
    end
    tally.needed++;
    if (count != 0) begin
      tally.fired++;
    end else begin
      if (tally.idle == 0) begin
        tally.first_idle = path;
      end
      tally.idle++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Summary and requirement, once the last instance has closed
  // ---------------------------------------------------------------------------
  function automatic string fire_text(fire_tally tally, fire_kind entry);
    if (tally.low == tally.high) begin
      return $sformatf("%0d %s", tally.low, tally.label);
    end
    if (tally.low != 0) begin
      return $sformatf("%0d to %0d %s", tally.low, tally.high, tally.label);
    end
    return $sformatf("up to %0d %s on %0d of %0d %s", tally.high, tally.label, tally.nonzero,
                     entry.instances, entry.noun);
  endfunction

  function automatic void fire_close(string kind, string path);
    fire_kind entry;
    string    head;
    string    text     [2];
    int       required;

    if (!fire_member(kind, path)) begin
      return;
    end
    entry = kinds[kind];
    entry.open--;
    if (entry.open != 0) begin
      return;
    end

    required = 0;
    foreach (entry.tallies[t]) begin
      fire_tally tally = entry.tallies[t];
      if (text[tally.line] != "") begin
        text[tally.line] = {text[tally.line], ", "};
      end
      text[tally.line] = {text[tally.line], fire_text(tally, entry)};
      required += int'(tally.needed != 0);
    end

    head = kind;
    if (entry.instances > 1) begin
      head = $sformatf("%s, %0d %s", head, entry.instances, entry.noun);
    end
    if (required != 0) begin
      head = $sformatf("%s, %0d of %0d counts required", head, required, entry.tallies.size());
    end
    foreach (text[line]) begin
      if (text[line] != "") begin
        $display("%s: %s", head, text[line]);
      end
    end

    foreach (entry.tallies[t]) begin
      fire_tally tally = entry.tallies[t];
      if (tally.needed == 0) begin
        continue;
      end
      if (tally.expected == EVERY && tally.idle != 0) begin
        $error("%s: count '%s' is zero on %0d of %0d %s that require it, first %s", kind,
               tally.label, tally.idle, tally.needed, entry.noun, tally.first_idle);
      end else if (tally.expected != EVERY && tally.fired != tally.expected) begin
        $error("%s: count '%s' is nonzero on %0d of %0d %s, %0d expected", kind, tally.label,
               tally.fired, tally.needed, entry.noun, tally.expected);
      end
    end
  endfunction

endpackage
