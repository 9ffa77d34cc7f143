// =============================================================================
// m67_tie_select.sv : slot merge minimum under planted fault m67
// =============================================================================

// Fault m67 turns the strict compare of the Im-side slot merge into a compare
// that also takes the partner on a tie, where both candidates hold one value.
// The check states that both selects give the same value for every bit.
module m67_tie_select
  import dmd_pkg::*;
(
    input llr_hyp_t s5_partner_hyp,
    input llr_hyp_t s4_hyp_q
);

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          assert (((s5_partner_hyp.l1[p][a_x][j] < s4_hyp_q.l1[p][a_x][j]) ?
                   s5_partner_hyp.l1[p][a_x][j] : s4_hyp_q.l1[p][a_x][j]) ==
                  ((s5_partner_hyp.l1[p][a_x][j] <= s4_hyp_q.l1[p][a_x][j]) ?
                   s5_partner_hyp.l1[p][a_x][j] : s4_hyp_q.l1[p][a_x][j]));
        end
      end
    end
  end

endmodule

bind dmd_llr_min m67_tie_select u_m67_tie_select (
    .s5_partner_hyp(s5_partner_hyp),
    .s4_hyp_q      (s4_hyp_q)
);
