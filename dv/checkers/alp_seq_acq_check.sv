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
    input wire          held,
    input wire          freeze,
    input wire [NP-1:0] code_walking,
    input wire [NP-1:0] pair_adapt,
    input wire [NP-1:0] pair_clear,
    input wire [NP-1:0] canc_clear,
    input wire [NP-1:0] cursor_hold,
    input wire [NP-1:0] pair_start,
    input wire [NP-1:0] pair_retry,
    input wire [NP-1:0] offset_run,
    input wire [NP-1:0] common_mask,
    input wire          lead_live,
    input wire [NP-1:0] passed,
    input wire          done,
    input wire          failed
);

    // A cleared pair never adapts, and a passed pair is never cleared
    assert property (@(posedge clk) disable iff (!rst_n) (pair_clear & pair_adapt) == '0)
    else $error("acq check: pair adapts while it is cleared");

    assert property (@(posedge clk) disable iff (!rst_n) (passed & pair_clear) == '0)
    else $error("acq check: passed pair cleared");

    // The cancellers are cleared only with their pair, and only in a held attempt
    assert property (@(posedge clk) disable iff (!rst_n) (canc_clear & ~(pair_clear & {NP{held}})) == '0)
    else $error("acq check: canceller clear 0x%0h outside a held pair's clear", canc_clear);

    // The cursor is held from a pair's clear until it passes
    assert property (@(posedge clk) disable iff (!rst_n) (pair_clear & ~cursor_hold) == '0)
    else $error("acq check: cursor free while its pair is cleared");

    assert property (@(posedge clk) disable iff (!rst_n) (passed & cursor_hold) == '0)
    else $error("acq check: cursor held after its pair passed");

    // Nothing runs outside the acquisition, from the first clock without run, or after it failed
    assert property (@(posedge clk) disable iff (!rst_n)
        !run |-> (pair_adapt | pair_clear | canc_clear | cursor_hold | passed | offset_run | pair_start |
                  pair_retry) == '0)
    else $error("acq check: pair active after the acquisition ended");

    assert property (@(posedge clk) disable iff (!rst_n) failed |-> (pair_adapt | pair_clear | passed | offset_run) == '0)
    else $error("acq check: pair active after the retries ran out");

    // Only used pairs take part
    assert property (@(posedge clk) disable iff (!rst_n)
        ((pair_adapt | pair_clear | passed | offset_run | pair_start | pair_retry) & ~used_pairs) == '0)
    else $error("acq check: unused pair active");

    // Starts and retries are one-clock pulses, and a pair starts only when its code stands still
    assert property (@(posedge clk) disable iff (!rst_n) (pair_start & $past(pair_start)) == '0)
    else $error("acq check: pair start longer than one clock");

    assert property (@(posedge clk) disable iff (!rst_n) (pair_retry & $past(pair_retry)) == '0)
    else $error("acq check: pair retry longer than one clock");

    assert property (@(posedge clk) disable iff (!rst_n) (pair_start & (code_walking | pair_retry)) == '0)
    else $error("acq check: pair started while its code walks");

    // Only an offset pair runs its offset loop, never the lead pair of an ordered start, never when frozen
    assert property (@(posedge clk) disable iff (!rst_n) (offset_run & lead_pair & {NP{!all_pairs}}) == '0)
    else $error("acq check: offset loop on the lead pair");

    assert property (@(posedge clk) disable iff (!rst_n) freeze |-> (offset_run | pair_adapt) == '0)
    else $error("acq check: loop or adaptation while frozen");

    assert property (@(posedge clk) disable iff (!rst_n) (offset_run & passed) == '0)
    else $error("acq check: offset loop of a passed pair");

    // The common loop takes the lead pair of an ordered start from the clock after its start until it is
    // cleared again, and other pairs only once they passed
    wire [NP-1:0] lead_started = lead_pair & (passed | (cursor_hold & ~pair_clear & ~pair_start));

    assert property (@(posedge clk) disable iff (!rst_n)
        all_pairs || ((common_mask & lead_pair) == lead_started && (common_mask & ~lead_pair & ~passed) == '0))
    else $error("acq check: common mask 0x%0h with passed 0x%0h", common_mask, passed);

    assert property (@(posedge clk) disable iff (!rst_n) lead_live == (!all_pairs && lead_started != '0))
    else $error("acq check: lead_live %0b with the lead pair's mask bit 0x%0h", lead_live, common_mask & lead_pair);

    // The master's mask holds exactly its passed pairs
    assert property (@(posedge clk) disable iff (!rst_n) !all_pairs || common_mask == passed)
    else $error("acq check: master common mask 0x%0h with passed 0x%0h", common_mask, passed);

    // Done means every used pair passed
    assert property (@(posedge clk) disable iff (!rst_n) done |-> (run && (passed | ~used_pairs) == '1 && !failed))
    else $error("acq check: done without every pair passed");

    // In an ordered start, other pairs run only after the lead pair passed
    assert property (@(posedge clk) disable iff (!rst_n)
        (!all_pairs && ((pair_adapt | pair_clear | offset_run) & ~lead_pair) != '0) |-> (passed & lead_pair) != '0)
    else $error("acq check: other pair started before the lead pair passed");

endmodule

bind alp_seq_acq alp_seq_acq_check u_seq_acq_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .used_pairs  (used_pairs),
    .lead_pair   (lead_pair),
    .run         (run),
    .all_pairs   (all_pairs),
    .held        (held),
    .freeze      (freeze),
    .code_walking(code_walking),
    .pair_adapt  (pair_adapt),
    .pair_clear  (pair_clear),
    .canc_clear  (canc_clear),
    .cursor_hold (cursor_hold),
    .pair_start  (pair_start),
    .pair_retry  (pair_retry),
    .offset_run  (offset_run),
    .common_mask (common_mask),
    .lead_live   (lead_live),
    .passed      (passed),
    .done        (done),
    .failed      (failed)
);
