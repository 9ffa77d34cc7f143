// =============================================================================
// dmd_tb_deposit.sv : counter deposits of the top-level testbench
// =============================================================================

// Bound into the testbench only when it runs the RTL, because the netlist of
// a gate-level run has no counter register of this name
module dmd_tb_deposit;

  import dmd_tb_pkg::*;

  // A deposit forces the whole counter array for one instant, a quarter cycle
  // after the edge, and the counters keep the value until their next edge
  always @(posedge tb.clk) begin
    logic [11:0] addr;
    logic [31:0] value;
    logic [$bits(tb.u_dut.u_regs.cnt_q)/32-1:0][31:0] counters;
    #(0.5ns);
    while (tb.env != null && tb.env.take_deposit(addr, value)) begin
      counters = tb.u_dut.u_regs.cnt_q;
      if (addr < 12'h020 || addr[1:0] != 2'b00 || (addr - 12'h020) / 4 >= $size(counters)) begin
        tb.env.fail($sformatf("deposit into %03h: not a global counter", addr));
        continue;
      end
      counters[(addr-12'h020)/4] = value;
      force tb.u_dut.u_regs.cnt_q = counters;
      release tb.u_dut.u_regs.cnt_q;
    end
  end

endmodule

bind tb dmd_tb_deposit u_tb_deposit ();
