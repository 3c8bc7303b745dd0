# Mutant 76: the reset value of rx_error_q in rtl/parity/mdn_parity_write.sv
# is all ones instead of zero. The mark of a lent quarter is read only for the
# write-out of a reconstruction quarter, which is queued by the quarter's last
# XOR, and the quarter's first XOR clears the mark.
#
# The proof assumes the order of the reconstruction port that mdn_parity
# asserts in simulation (mdn_parity_rx_first_begins): a quarter's XORs begin
# with a first one, in a lent quarter of one of the slots
# (mdn_parity_rx_slot_range). The file below binds the rule into both copies as an
# immediate assumption on the XORs that the write stage takes, with the same
# tracking of the quarters between their first and last XOR. It also assumes
# that a job or write-out starts only from a queued entry
# (mdn_parity_job_start_queued, mdn_parity_rjob_start_queued) and that a
# write response comes only for a started write (mdn_parity_response_expected).
#
# The marks, the job, retry, write-out and response queues, the job source
# flags and the repeat of a failed write-out are kept. Every other flip-flop
# is cut into an input (its value) and an output (its next value), shared by
# both copies. PDR on that miter had no answer after 320 s, so the kept
# registers other than the marks are also brought out and compared, and the
# bound file asserts in each copy that every queued write-out names a quarter
# that has taken a first XOR since the reset, and that no stream job is marked
# as a write-out. The marks are compared only for those quarters. k-induction
# then proves the miter.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/parity/mdn_parity_pkg.sv gold/rtl/parity/mdn_parity_write.sv rx_rule.sv --top mdn_parity_write
hierarchy -top mdn_parity_write
proc
flatten
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:rx_error_q* c:u_rx_rule.* c:u_recon_jobs.* c:u_responses.* c:u_jobs.* c:u_write_retries.* c:in_job_q* c:from_retry_q* c:rjob_again_q* c:rjob_again_data_q* %u %u %u %u %u %u %u %u %u %i
select -set same @keep c:rx_error_q* %d %co:+[Q] w:* %i
expose -evert-dff t:$dff @keep %d
expose @same w:u_rx_rule.error_seen %u
select -set reach w:rx_error_q %co*
delete -output o:* @reach @same w:u_rx_rule.error_seen %u %u %d
opt_clean
rename mdn_parity_write gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/parity/mdn_parity_pkg.sv gate/rtl/parity/mdn_parity_write.sv rx_rule.sv --top mdn_parity_write
hierarchy -top mdn_parity_write
proc
flatten
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:rx_error_q* c:u_rx_rule.* c:u_recon_jobs.* c:u_responses.* c:u_jobs.* c:u_write_retries.* c:in_job_q* c:from_retry_q* c:rjob_again_q* c:rjob_again_data_q* %u %u %u %u %u %u %u %u %u %i
select -set same @keep c:rx_error_q* %d %co:+[Q] w:* %i
expose -evert-dff t:$dff @keep %d
expose @same w:u_rx_rule.error_seen %u
select -set reach w:rx_error_q %co*
delete -output o:* @reach @same w:u_rx_rule.error_seen %u %u %d
opt_clean
rename mdn_parity_write gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate

[file rx_rule.sv]
module mdn_parity_rx_rule
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     rx_take_i,
    input recon_xor_t                               rx_i,
    input logic                                     job_start_i,
    input logic                                     job_valid_o,
    input logic                                     rjob_start_i,
    input logic                                     rjob_valid_o,
    input logic                                     b_valid_i,
    input logic                                     bp_valid,
    input logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_error_q,
    input logic                                     in_job_q,
    input logic                                     from_retry_q,
    input logic                                     rjob_again_q,
    input wr_job_t                                  rjob_again_data_q,
    input logic [$bits(wr_job_t)-1:0]               rjob_storage  [ReconJobDepth],
    input logic [1:0]                               rjob_rd_ptr,
    input logic [1:0]                               rjob_wr_ptr,
    input logic [2:0]                               rjob_count,
    input logic [$bits(wr_job_t)-1:0]               resp_storage  [ResponseDepth],
    input logic [2:0]                               resp_rd_ptr,
    input logic [2:0]                               resp_wr_ptr,
    input logic [3:0]                               resp_count,
    input logic [$bits(wr_job_t)-1:0]               job_storage   [JobDepth],
    input logic [2:0]                               job_rd_ptr,
    input logic [2:0]                               job_wr_ptr,
    input logic [3:0]                               job_count,
    input logic [$bits(wr_job_t)-1:0]               retry_storage [ResponseDepth],
    input logic [2:0]                               retry_rd_ptr,
    input logic [2:0]                               retry_wr_ptr,
    input logic [3:0]                               retry_count
);
  logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_begun_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] started_q;
  (* keep *) logic [NumSlots-1:0][QuartersPerSlot-1:0] error_seen;
  wr_job_t job;

  // Track the quarters between their first and last XOR, and those that took a first XOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_begun_q <= '0;
      started_q  <= '0;
    end else if (rx_take_i) begin
      rx_begun_q[rx_i.qtr.slot][rx_i.qtr.quarter] <= !rx_i.last;
      if (rx_i.first) begin
        started_q[rx_i.qtr.slot][rx_i.qtr.quarter] <= 1'b1;
      end
    end
  end

  // Compare the marks of the quarters that took a first XOR
  assign error_seen = rx_error_q & started_q;

  always_comb begin
    if (rst_ni) begin
      // Port rules
      if (rx_take_i) begin
        assume (32'(rx_i.qtr.slot) < NumSlots);
      end
      if (rx_take_i && !rx_i.first) begin
        assume (rx_begun_q[rx_i.qtr.slot][rx_i.qtr.quarter]);
      end
      assume (!job_start_i || job_valid_o);
      assume (!rjob_start_i || rjob_valid_o);
      assume (!b_valid_i || bp_valid);

      // Queue shapes
      assert (rjob_count <= 3'(ReconJobDepth) && rjob_wr_ptr == 2'(rjob_rd_ptr + 2'(rjob_count)));
      assert (resp_count <= 4'(ResponseDepth) && resp_wr_ptr == 3'(resp_rd_ptr + 3'(resp_count)));
      assert (job_count <= 4'(JobDepth) && job_wr_ptr == 3'(job_rd_ptr + 3'(job_count)));
      assert (retry_count <= 4'(ResponseDepth)
              && retry_wr_ptr == 3'(retry_rd_ptr + 3'(retry_count)));

      // A job in progress is still at the head of the queue it came from
      if (in_job_q) begin
        assert (from_retry_q ? retry_count != '0 : job_count != '0);
      end

      // Queued write-outs name quarters that took a first XOR, and stream jobs are no write-outs
      assert ((rx_begun_q & ~started_q) == '0);
      if (rjob_again_q) begin
        assert (started_q[rjob_again_data_q.slot][rjob_again_data_q.quarter]);
      end
      for (int unsigned e = 0; e < ReconJobDepth; e++) begin
        job = wr_job_t'(rjob_storage[e]);
        if (2'(e - rjob_rd_ptr) < 3'(rjob_count) || rjob_count == 3'd4) begin
          assert (job.recon && started_q[job.slot][job.quarter]);
        end
      end
      for (int unsigned e = 0; e < ResponseDepth; e++) begin
        job = wr_job_t'(resp_storage[e]);
        if ((4'(3'(e - resp_rd_ptr)) < resp_count) && job.recon) begin
          assert (started_q[job.slot][job.quarter]);
        end
      end
      for (int unsigned e = 0; e < JobDepth; e++) begin
        job = wr_job_t'(job_storage[e]);
        if (4'(3'(e - job_rd_ptr)) < job_count) begin
          assert (!job.recon);
        end
      end
      for (int unsigned e = 0; e < ResponseDepth; e++) begin
        job = wr_job_t'(retry_storage[e]);
        if (4'(3'(e - retry_rd_ptr)) < retry_count) begin
          assert (!job.recon);
        end
      end
    end
  end
endmodule

bind mdn_parity_write mdn_parity_rx_rule u_rx_rule (
    .*,
    .rjob_storage (u_recon_jobs.storage_q),
    .rjob_rd_ptr  (u_recon_jobs.rd_ptr_q),
    .rjob_wr_ptr  (u_recon_jobs.wr_ptr_q),
    .rjob_count   (u_recon_jobs.count_q),
    .resp_storage (u_responses.storage_q),
    .resp_rd_ptr  (u_responses.rd_ptr_q),
    .resp_wr_ptr  (u_responses.wr_ptr_q),
    .resp_count   (u_responses.count_q),
    .job_storage  (u_jobs.storage_q),
    .job_rd_ptr   (u_jobs.rd_ptr_q),
    .job_wr_ptr   (u_jobs.wr_ptr_q),
    .job_count    (u_jobs.count_q),
    .retry_storage(u_write_retries.storage_q),
    .retry_rd_ptr (u_write_retries.rd_ptr_q),
    .retry_wr_ptr (u_write_retries.wr_ptr_q),
    .retry_count  (u_write_retries.count_q)
);
