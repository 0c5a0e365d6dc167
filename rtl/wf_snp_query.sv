// QUERY contexts: holders and owner collected from the answers to each recovery QUERY.
`include "wf_assert.svh"

module wf_snp_query
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // START
    input logic      qry_start_valid_i,
    input trk_t      qry_start_trk_i,
    input trk_mask_t busy_i,

    // ACCEPTED ANSWERS
    // verilator lint_off UNUSEDSIGNAL
    // Only the op and source of a lane are read here.
    input rsp_in_flit_t [RspInLanes-1:0] lane_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [RspInLanes-1:0] lane_ok_i,
    input trk_t         [RspInLanes-1:0] lane_trk_i,

    // RESULT
    output logic        qry_done_valid_o,
    output trk_t        qry_done_trk_o,
    output agent_mask_t qry_holders_o,
    output logic        qry_owner_valid_o,
    output agent_t      qry_owner_o,
    output logic        qry_owner_dirty_o
);

  localparam int unsigned NumCtx = NumRcvTrk;
  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // QUERY CONTEXTS
  logic        [NumCtx-1:0] ctx_valid_q;
  trk_t        [NumCtx-1:0] ctx_trk_q;
  agent_mask_t [NumCtx-1:0] ctx_holders_q;
  logic        [NumCtx-1:0] ctx_owner_valid_q;
  agent_t      [NumCtx-1:0] ctx_owner_q;
  logic        [NumCtx-1:0] ctx_dirty_q;
  logic        [NumCtx-1:0] ctx_free;
  logic        [NumCtx-1:0] ctx_done;
  logic                     ctx_alloc;
  logic        [  CtxW-1:0] ctx_alloc_idx;
  logic                     ctx_report;
  logic        [  CtxW-1:0] ctx_report_idx;

  always_comb begin
    ctx_alloc = 1'b0;
    ctx_alloc_idx = '0;
    ctx_report = 1'b0;
    ctx_report_idx = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_free[c] = !ctx_valid_q[c];
      ctx_done[c] = ctx_valid_q[c] && !busy_i[ctx_trk_q[c]];
      if (qry_start_valid_i && ctx_free[c] && !ctx_alloc) begin
        ctx_alloc = 1'b1;
        ctx_alloc_idx = CtxW'(c);
      end
      if (ctx_done[c] && !ctx_report) begin
        ctx_report = 1'b1;
        ctx_report_idx = CtxW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_trk_q <= '0;
      ctx_holders_q <= '0;
      ctx_owner_valid_q <= '0;
      ctx_owner_q <= '0;
      ctx_dirty_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_alloc && (ctx_alloc_idx == CtxW'(c))) begin
          ctx_valid_q[c] <= 1'b1;
          ctx_trk_q[c] <= qry_start_trk_i;
          ctx_holders_q[c] <= '0;
          ctx_owner_valid_q[c] <= 1'b0;
          ctx_dirty_q[c] <= 1'b0;
        end else if (ctx_valid_q[c]) begin
          if (ctx_report && (ctx_report_idx == CtxW'(c))) begin
            ctx_valid_q[c] <= 1'b0;
          end
          for (int l = RspInLanes - 1; l >= 0; l--) begin
            if (lane_ok_i[l] && (lane_trk_i[l] == ctx_trk_q[c]) && (lane_i[l].op != RSP_QRY_I)) begin
              ctx_holders_q[c][lane_i[l].src] <= 1'b1;
            end
          end
          // Lane 0 wins when two lanes claim ownership in one cycle, and the first owner stays.
          if (!ctx_owner_valid_q[c]) begin
            for (int l = RspInLanes - 1; l >= 0; l--) begin
              if (lane_ok_i[l] && (lane_trk_i[l] == ctx_trk_q[c]) &&
                  (lane_i[l].op inside {RSP_QRY_E, RSP_QRY_O, RSP_QRY_M})) begin
                ctx_owner_valid_q[c] <= 1'b1;
                ctx_owner_q[c] <= lane_i[l].src;
                ctx_dirty_q[c] <= (lane_i[l].op != RSP_QRY_E);
              end
            end
          end
        end
      end
    end
  end

  // RESULT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qry_done_valid_o <= 1'b0;
      qry_done_trk_o <= '0;
      qry_holders_o <= '0;
      qry_owner_valid_o <= 1'b0;
      qry_owner_o <= '0;
      qry_owner_dirty_o <= 1'b0;
    end else begin
      qry_done_valid_o <= ctx_report;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_report && (ctx_report_idx == CtxW'(c))) begin
          qry_done_trk_o <= ctx_trk_q[c];
          qry_holders_o <= ctx_holders_q[c];
          qry_owner_valid_o <= ctx_owner_valid_q[c];
          qry_owner_o <= ctx_owner_q[c];
          qry_owner_dirty_o <= ctx_dirty_q[c];
        end
      end
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(QryNoContext_A, qry_start_valid_i && !ctx_alloc)
  `WF_ASSERT_KNOWN(QryDoneKnown_A, qry_done_valid_o)
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    `WF_ASSERT_NEVER(OwnerNotHolder_A,
                     ctx_valid_q[c] && ctx_owner_valid_q[c] && !ctx_holders_q[c][ctx_owner_q[c]])
  end

endmodule
