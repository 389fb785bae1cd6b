// Equalizer acquisition checker

module alp_seq_acq_check #(
    parameter integer NP = 4
) (
    input wire          clk,
    input wire          rst_n,
    input wire [NP-1:0] used_pairs,
    input wire [NP-1:0] lead_pair,
    input wire          run,
    input wire          all_pairs,
    input wire          freeze,
    input wire [NP-1:0] pair_adapt,
    input wire [NP-1:0] pair_blind,
    input wire [NP-1:0] pair_clear,
    input wire [NP-1:0] det_mask,
    input wire          loop_hold,
    input wire [NP-1:0] passed,
    input wire          search_start,
    input wire          done,
    input wire          failed
);

    // A blind pair adapts unless frozen, and a cleared pair never adapts
    assert property (@(posedge clk) disable iff (!rst_n) (pair_blind & ~pair_adapt) == '0 || freeze)
    else $error("acq check: blind pair 0x%0h without adaptation", pair_blind & ~pair_adapt);

    assert property (@(posedge clk) disable iff (!rst_n) (pair_clear & pair_adapt) == '0)
    else $error("acq check: pair adapts while it is cleared");

    // A passed pair is neither blind nor cleared
    assert property (@(posedge clk) disable iff (!rst_n) (passed & (pair_blind | pair_clear)) == '0)
    else $error("acq check: passed pair blind or cleared");

    // Nothing runs outside the acquisition or after it failed
    assert property (@(posedge clk) disable iff (!rst_n) $past(!run) |-> (pair_adapt | pair_clear | passed) == '0)
    else $error("acq check: pair active after the acquisition ended");

    assert property (@(posedge clk) disable iff (!rst_n) failed |-> (pair_adapt | pair_clear | passed) == '0)
    else $error("acq check: pair active after the retries ran out");

    // Only used pairs take part
    assert property (@(posedge clk) disable iff (!rst_n) ((pair_adapt | pair_clear | passed) & ~used_pairs) == '0)
    else $error("acq check: unused pair active");

    // The search start is one clock long, and the master never searches
    assert property (@(posedge clk) disable iff (!rst_n) search_start |=> !search_start)
    else $error("acq check: search start longer than one clock");

    assert property (@(posedge clk) disable iff (!rst_n) search_start |-> !all_pairs)
    else $error("acq check: search start in a start of all pairs");

    // The loop always includes the lead pair, and other pairs only once they passed
    assert property (@(posedge clk) disable iff (!rst_n)
        (det_mask & lead_pair) == lead_pair && (det_mask & ~lead_pair & ~passed) == '0)
    else $error("acq check: detector mask 0x%0h with passed 0x%0h", det_mask, passed);

    // The loop holds only while the lead pair of an ordered start adapts before its pass
    assert property (@(posedge clk) disable iff (!rst_n)
        loop_hold |-> (!all_pairs && (lead_pair & pair_adapt & ~passed) != '0) || freeze)
    else $error("acq check: loop held without a training lead pair");

    // Done means every used pair passed
    assert property (@(posedge clk) disable iff (!rst_n) done |-> (run && (passed | ~used_pairs) == '1 && !failed))
    else $error("acq check: done without every pair passed");

    // In an ordered start, other pairs run only after the lead pair passed
    assert property (@(posedge clk) disable iff (!rst_n)
        (!all_pairs && ((pair_adapt | pair_clear) & ~lead_pair) != '0) |-> (passed & lead_pair) != '0)
    else $error("acq check: other pair started before the lead pair passed");

endmodule

bind alp_seq_acq alp_seq_acq_check u_seq_acq_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .used_pairs  (used_pairs),
    .lead_pair   (lead_pair),
    .run         (run),
    .all_pairs   (all_pairs),
    .freeze      (freeze),
    .pair_adapt  (pair_adapt),
    .pair_blind  (pair_blind),
    .pair_clear  (pair_clear),
    .det_mask    (det_mask),
    .loop_hold   (loop_hold),
    .passed      (passed),
    .search_start(search_start),
    .done        (done),
    .failed      (failed)
);
