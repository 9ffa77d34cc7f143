// =============================================================================
// vin_context.svh : store and slot table writes of one context
// =============================================================================

// Included inside the testbench module, whose clk, mode, tone_ref, addr_mode,
// slot_write signals and two_of() the task uses by name.

// Stores every tone of a context below its length, one a cycle, with the
// slot table write beside each store write
task automatic write_context(input int ctx);
  for (int t = 0; t < int'(mode[ctx].length); t++) begin
    int addr;
    addr            = int'(mode[ctx].base) + t;
    addr_mode[addr] = tone_ref[ctx][t];
    slot_write      = 1'b1;
    slot_write_ctx  = CTX_W'(ctx);
    slot_write_tone = TONE_W'(t);
    slot_write_two  = two_of(ctx, t);
    @(negedge clk);
  end
  slot_write = 1'b0;
endtask
