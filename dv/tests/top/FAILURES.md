# Top-level test failures

Each case below was reduced from a failing top-level test. The expected
result comes from the interface specification and the bench reference model,
never from the design. Cycle numbers are clock cycles from the start of the
test, as the bench prints them. To rerun a case, use the test named in its
heading with the build and seed given.

## Open

### 1. Parity program late at the edge of the buffer latency bound

Tests `top_parity_edge` (default build, seed 1) and `top_parity_edge_proof`
(proof build, seed 1).

| | |
|---|---|
| Stimulus | Buffer read latency 4 to 8 cycles and write response 120 to 124, so read plus write response stays within the 128 cycles of the bound. No channel backpressure, NAND programs of 150 to 400 cycles, `PAD_IDLE` 65,535. A 16 KiB write, then a flush two cycles later. |
| Expected | The stripe's parity program within 1,200 cycles of the flush handshake, with the parity die idle. |
| Seen | 1,252 cycles in the default build (parity on die 48, row 0) and 1,207 in the proof build. Stripes filled by host data alone take 1,178 to 1,184 cycles under the same latencies. |

## Resolved

These cases failed in earlier runs and pass now.

| Case | Resolution |
|---|---|
| APB not ready in the first access after reset | The specification now allows `pready` low for the two cycles in which the internal reset is released. |
| Command port open while `CTRL.QUIESCE` is set | The port now closes on quiesce, as the specification states. |
| Summary pages past the last data page hold zeros | The specification now makes the data pages after the needed summary pages pad pages of zeros. |
| Table image packed at a 41-bit stride | The specification now gives 41-bit entries. |
| A program failure does not exclude the die | The die is now excluded, and `DIE_STATUS` counts consecutive failures. |
| Summary copy read a staging beat before its write (`top_backpressure`, proof build, seeds 2 and 3) | The copy now waits until no P2L beat is pending. |
| Translation rate 8.55 cycles per read | Now 7.73. |
| Parity program after 1,428 to 1,523 cycles in the proof build | Now 1,171 at most. |
| Host rejection entries not carrying the bare tag | The specification now gives op, tag and count in the information word. |
| Outputs high until the first clock edge of a reset, from a random start | The reset now clears the outputs at once. |
| Parity program 3,507 cycles late while long data programs fill the pool (`tr_pool_full`) | Now 1,136 at most. |
