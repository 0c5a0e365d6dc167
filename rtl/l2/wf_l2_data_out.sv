// DAT-out queues of the L2: forwarded, BINV and writeback beats, sent in turn on credits.
`include "wf_assert.svh"

module wf_l2_data_out
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
#(
    parameter  int unsigned Depth      = 2,
    localparam int unsigned NumClasses = 3,
    localparam int unsigned CountW     = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // BEATS
    // Class bits: 0 forwarded, 1 BINV, 2 writeback.
    input  logic          [NumClasses-1:0] reserve_i,    // a read for a beat of the class starts
    output logic          [NumClasses-1:0] room_o,
    input  logic          [NumClasses-1:0] push_i,
    input  fwd_dat_flit_t                  push_fwd_i,
    input  dat_in_flit_t                   push_home_i,
    input  slice_id_t                      push_slice_i, // home of a BINV or writeback beat

    // DAT OUT
    output logic        dat_out_valid_o,
    output l2_dat_out_t dat_out_o,
    output slice_id_t   dat_out_slice_o,
    input  logic        dat_out_crd_i
);

  localparam int unsigned ClassFwd = 0;
  localparam int unsigned ClassBinv = 1;
  localparam int unsigned ClassWb = 2;

  // QUEUES
  logic          [NumClasses-1:0] in_ready;
  logic          [NumClasses-1:0] head_valid;
  logic          [NumClasses-1:0] pop;
  fwd_dat_flit_t                  fwd_head;
  dat_in_flit_t                   binv_head;
  dat_in_flit_t                   wb_head;
  slice_id_t                      binv_slice;
  slice_id_t                      wb_slice;

  wf_fifo #(
      .Width($bits(fwd_dat_flit_t)),
      .Depth(Depth)
  ) u_fwd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i[ClassFwd]),
      .in_ready_o (in_ready[ClassFwd]),
      .in_data_i  (push_fwd_i),
      .out_valid_o(head_valid[ClassFwd]),
      .out_ready_i(pop[ClassFwd]),
      .out_data_o (fwd_head)
  );

  wf_fifo #(
      .Width($bits(slice_id_t) + $bits(dat_in_flit_t)),
      .Depth(Depth)
  ) u_binv_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i[ClassBinv]),
      .in_ready_o (in_ready[ClassBinv]),
      .in_data_i  ({push_slice_i, push_home_i}),
      .out_valid_o(head_valid[ClassBinv]),
      .out_ready_i(pop[ClassBinv]),
      .out_data_o ({binv_slice, binv_head})
  );

  wf_fifo #(
      .Width($bits(slice_id_t) + $bits(dat_in_flit_t)),
      .Depth(Depth)
  ) u_wb_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i[ClassWb]),
      .in_ready_o (in_ready[ClassWb]),
      .in_data_i  ({push_slice_i, push_home_i}),
      .out_valid_o(head_valid[ClassWb]),
      .out_ready_i(pop[ClassWb]),
      .out_data_o ({wb_slice, wb_head})
  );

  // RESERVATIONS
  // A slot is taken when the read for its beat starts, so a beat never waits for room.
  logic [NumClasses-1:0][CountW-1:0] reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (reserve_i[cls] != pop[cls]) begin
          reserved_q[cls] <= reserve_i[cls] ? reserved_q[cls] + CountW'(1'b1)
                                            : reserved_q[cls] - CountW'(1'b1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      room_o[cls] = (32'(reserved_q[cls]) < Depth);
    end
  end

  // CREDITS
  logic credit;
  logic send;

  wf_credit_counter #(
      .Width(CreditW)
  ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (dat_out_crd_i),
      .dec_i  (send),
      .avail_o(credit)
  );

  // TURNS
  // The classes take turns beat by beat. A fixed priority would let a stream of forwards hold
  // writeback and BINV beats past the home's wait for them.
  logic [NumClasses-1:0] turn;
  logic turn_valid;
  logic [1:0] turn_idx;

  wf_rr_arb #(
      .N(NumClasses)
  ) u_turn (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (head_valid),
      .advance_i(send),
      .valid_o  (turn_valid),
      .gnt_o    (turn),
      .idx_o    (turn_idx)
  );

  assign send = credit && turn_valid;
  assign pop  = send ? turn : '0;

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_out_valid_o <= 1'b0;
      dat_out_o <= '0;
      dat_out_slice_o <= '0;
    end else begin
      dat_out_valid_o <= send;
      if (send) begin
        dat_out_o.body <= '0;
        if (pop[ClassFwd]) begin
          dat_out_o.kind <= DAT_FWD;
          dat_out_o.body[FwdDatW-1:0] <= fwd_head;
        end else begin
          dat_out_o.kind <= DAT_HOME;
          dat_out_o.body[$bits(dat_in_flit_t)-1:0] <= pop[ClassBinv] ? binv_head : wb_head;
          dat_out_slice_o <= pop[ClassBinv] ? binv_slice : wb_slice;
        end
      end
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(PushWithoutRoom_A, (push_i & ~in_ready) != '0)
  `WF_ASSERT_NEVER(ReserveWithoutRoom_A, (reserve_i & ~room_o) != '0)
  `WF_ASSERT(OneSend_A, $countones(pop) <= 1)
  `WF_ASSERT_IMPLIES(TurnIndex_A, turn_valid, turn[turn_idx])
  `WF_ASSERT(ReservedCoversQueue_A, !head_valid[ClassFwd] || reserved_q[ClassFwd] != '0)
  `WF_ASSERT_KNOWN(DatOutValidKnown_A, dat_out_valid_o)
  `WF_ASSERT_KNOWN(PushKnown_A, push_i)
  `WF_COVER(FwdPassesHome_C, pop[ClassFwd] && (head_valid[ClassBinv] || head_valid[ClassWb]))
  `WF_COVER(HomePassesFwd_C, (pop[ClassBinv] || pop[ClassWb]) && head_valid[ClassFwd])
  `WF_COVER(BeatWaitsCredit_C, !credit && head_valid != '0)

endmodule
