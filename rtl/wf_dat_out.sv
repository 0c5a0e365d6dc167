// DAT-out egress: queued jobs send two beats each from the read buffer, one DAT-out credit per beat.
`include "wf_assert.svh"

module wf_dat_out
  import wf_pkg::*;
#(
    parameter  int unsigned JobDepth  = 4,
    localparam int unsigned RbufAddrW = TrkW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // JOBS
    input  logic      dout_valid_i,
    input  trk_t      dout_trk_i,
    input  dout_job_t dout_job_i,
    output logic      dout_ready_o,
    output trk_mask_t dout_done_o,
    input  trk_mask_t slot_poison_i,

    // READ BUFFER READ PORT
    output logic                  rbuf_re_o,
    output logic  [RbufAddrW-1:0] rbuf_raddr_o,
    input  data_t                 rbuf_rdata_i,

    // DAT OUT
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_o,
    input  logic          dat_out_crd_i
);

  localparam int unsigned CreditW = 8;

  typedef struct packed {
    trk_t      trk;
    dout_job_t job;
  } job_entry_t;

  // JOB QUEUE
  job_entry_t in_entry;
  job_entry_t head;
  logic       head_valid;
  logic       head_pop;

  assign in_entry.trk = dout_trk_i;
  assign in_entry.job = dout_job_i;

  wf_fifo #(
      .Width($bits(job_entry_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dout_valid_i),
      .in_ready_o (dout_ready_o),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head)
  );

  // CREDITS
  logic credit;
  logic beat_issue;

  wf_credit_counter #(
      .Width(CreditW)
  ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (dat_out_crd_i),
      .dec_i  (beat_issue),
      .avail_o(credit)
  );

  // BEAT ISSUE
  logic beat_q;

  assign beat_issue = head_valid && credit;
  assign head_pop = beat_issue && beat_q;
  assign rbuf_re_o = beat_issue && !head.job.no_data;
  assign rbuf_raddr_o = {head.trk, beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (beat_issue) begin
      beat_q <= !beat_q;
    end
  end

  // READ STAGE
  logic       read_valid_q;
  job_entry_t read_entry_q;
  logic       read_beat_q;
  logic       read_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= beat_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_issue) begin
      read_entry_q  <= head;
      read_beat_q   <= beat_q;
      read_poison_q <= head.job.poison || (!head.job.no_data && slot_poison_i[head.trk]);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_out_valid_o <= 1'b0;
      dat_out_o <= '0;
      dout_done_o <= '0;
    end else begin
      dat_out_valid_o <= read_valid_q;
      dout_done_o <= '0;
      if (read_valid_q) begin
        dat_out_o.dest <= read_entry_q.job.dest;
        dat_out_o.txn <= read_entry_q.job.txn;
        dat_out_o.htag <= read_entry_q.job.htag;
        dat_out_o.beat <= read_beat_q;
        dat_out_o.grant <= read_entry_q.job.grant;
        dat_out_o.poison <= read_poison_q;
        dat_out_o.error <= read_entry_q.job.error;
        dat_out_o.data <= read_entry_q.job.no_data ? '0 : rbuf_rdata_i;
        dout_done_o[read_entry_q.trk] <= read_beat_q;
      end
    end
  end

  // ASSERTIONS
  `WF_ASSERT(JobStable_A, dout_valid_i && !dout_ready_o |=> dout_valid_i && $stable(dout_trk_i)
                          && $stable(dout_job_i))
  `WF_ASSERT_NEVER(BeatWithoutCredit_A, beat_issue && !credit)
  `WF_ASSERT_KNOWN(DatOutValidKnown_A, dat_out_valid_o)

endmodule
