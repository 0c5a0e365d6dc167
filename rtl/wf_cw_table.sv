// Completion-wait entries: keep a completed read's line blocked until its COMP_ACK.
`include "wf_assert.svh"

module wf_cw_table
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // allocation, up to two per cycle
    input  logic        [      1:0]          alloc_valid_i,
    input  logic        [      1:0][CwW-1:0] alloc_cw_i,
    input  logic                             rsp_failed_i,     // port 0 goes to a failed agent
    // agent and line of the entries allocated last cycle
    input  logic        [      1:0]          fill_valid_i,
    input  logic        [      1:0][CwW-1:0] fill_cw_i,
    input  agent_t      [      1:0]          fill_agent_i,
    input  local_addr_t [      1:0]          fill_addr_i,
    // tracker of the DAT allocated on port 1, and the trackers whose last beat left
    input  trk_t                             dout_trk_i,
    input  trk_mask_t                        dout_done_i,
    input  logic                             dout_failed_i,
    // acknowledge and release
    input  logic        [NumCw-1:0]          comp_ack_i,
    input  logic        [NumCw-1:0]          holder_waiter_i,
    input  logic        [NumCw-1:0]          rel_load_i,
    input  logic        [NumCw-1:0]          rel_present_i,
    input  logic        [NumCw-1:0]          svc_load_i,
    input  logic                             tick_i,
    input  logic                             timeout_en_i,
    output logic        [NumCw-1:0]          free_o,
    output logic        [NumCw-1:0]          rel_req_o,
    output logic        [NumCw-1:0]          rel_fast_o,
    output logic        [NumCw-1:0]          set_rel_o,
    output logic        [NumCw-1:0]          svc_req_o,
    output logic        [NumCw-1:0]          ack_wait_o,
    output agent_t      [NumCw-1:0]          agent_o,
    output local_addr_t [NumCw-1:0]          addr_o
);

  localparam int unsigned AgeW = 3;
  localparam logic [AgeW-1:0] AgeExpire = AgeW'(5);

  typedef enum logic [1:0] {
    CW_FREE    = 2'd0,
    CW_WAIT    = 2'd1,
    CW_RELEASE = 2'd2
  } cw_state_e;

  cw_state_e [NumCw-1:0] state_q;
  cw_state_e [NumCw-1:0] state_d;
  logic [NumCw-1:0] rel_sel_q;
  logic [NumCw-1:0] rel_sel_d;
  logic [NumCw-1:0][AgeW-1:0] age_q;
  logic [NumCw-1:0][AgeW-1:0] age_d;
  logic [NumCw-1:0] dat_q;  // DAT beats still to leave, the wait has not started
  logic [NumCw-1:0] dat_d;
  trk_t [NumCw-1:0] dat_trk_q;
  logic [NumCw-1:0] waiting;
  agent_t [NumCw-1:0] agent_q;
  local_addr_t [NumCw-1:0] addr_q;
  logic [NumCw-1:0] alloc_hit;
  logic [NumCw-1:0] filling;  // agent and line written this cycle
  logic [NumCw-1:0] skip;  // the wait would start on a failed agent
  logic rsp_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_failed_q <= 1'b0;
    end else begin
      rsp_failed_q <= rsp_failed_i;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCw; c++) begin
      alloc_hit[c] = (alloc_valid_i[0] && alloc_cw_i[0] == CwW'(c)) ||
          (alloc_valid_i[1] && alloc_cw_i[1] == CwW'(c));

      waiting[c] = state_q[c] == CW_WAIT && !dat_q[c];
      filling[c] = (fill_valid_i[0] && fill_cw_i[0] == CwW'(c)) ||
          (fill_valid_i[1] && fill_cw_i[1] == CwW'(c));

      // A COMP to a failed agent is released at its fill, because the line moves into the hazard
      // CAM only then. A DAT is released when its last beat leaves.
      skip[c] = (fill_valid_i[0] && fill_cw_i[0] == CwW'(c) && rsp_failed_q) ||
          (dat_q[c] && dout_done_i[dat_trk_q[c]] && dout_failed_i);

      free_o[c] = state_q[c] == CW_FREE;
      rel_fast_o[c] = state_q[c] == CW_RELEASE && !holder_waiter_i[c] && !rel_sel_q[c];
      rel_req_o[c] = state_q[c] == CW_RELEASE && holder_waiter_i[c] && !rel_sel_q[c];
      set_rel_o[c] = rel_fast_o[c] || rel_present_i[c];
      svc_req_o[c] = waiting[c] && age_q[c] == AgeExpire && !comp_ack_i[c];

      // The wait closes at expiry and on the first COMP_ACK taken, so a COMP_ACK checked in
      // either cycle is dropped and never meets the timeout service of its own wait. In the fill
      // cycle the entry still holds the agent of its last wait, so no COMP_ACK is taken then.
      ack_wait_o[c] = waiting[c] && age_q[c] != AgeExpire && !comp_ack_i[c] && !filling[c] &&
          !skip[c];

      state_d[c] = state_q[c];
      rel_sel_d[c] = rel_sel_q[c] || rel_load_i[c];
      unique case (state_q[c])
        CW_WAIT: begin
          if (comp_ack_i[c] || svc_load_i[c] || skip[c]) begin
            state_d[c] = CW_RELEASE;
          end
        end
        CW_RELEASE: begin
          if (rel_fast_o[c] || rel_present_i[c]) begin
            state_d[c]   = CW_FREE;
            rel_sel_d[c] = 1'b0;
          end
        end
        default: ;
      endcase
      if (alloc_hit[c]) begin
        state_d[c]   = CW_WAIT;
        rel_sel_d[c] = 1'b0;
      end

      // A DAT can wait for DAT-out credits, so its COMP_ACK wait starts after the last beat.
      dat_d[c] = dat_q[c] && !dout_done_i[dat_trk_q[c]];
      if (alloc_hit[c]) begin
        dat_d[c] = alloc_valid_i[1] && alloc_cw_i[1] == CwW'(c);
      end

      age_d[c] = age_q[c];
      if (!waiting[c] || !timeout_en_i) begin
        age_d[c] = '0;
      end else if (tick_i && age_q[c] != AgeExpire) begin
        age_d[c] = age_q[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NumCw{CW_FREE}};
      rel_sel_q <= '0;
      age_q     <= '0;
      dat_q     <= '0;
    end else begin
      state_q   <= state_d;
      rel_sel_q <= rel_sel_d;
      age_q     <= age_d;
      dat_q     <= dat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (fill_valid_i[k]) begin
        agent_q[fill_cw_i[k]] <= fill_agent_i[k];
        addr_q[fill_cw_i[k]]  <= fill_addr_i[k];
      end
    end
    if (alloc_valid_i[1]) begin
      dat_trk_q[alloc_cw_i[1]] <= dout_trk_i;
    end
  end

  assign agent_o = agent_q;
  assign addr_o  = addr_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_alloc_busy, (alloc_hit & ~free_o) != '0)
  `WF_ASSERT_NEVER(a_alloc_twice, alloc_valid_i == 2'b11 && alloc_cw_i[0] == alloc_cw_i[1])
  `WF_ASSERT(a_fill0, alloc_valid_i[0] |=> fill_valid_i[0] && fill_cw_i[0] == $past(alloc_cw_i[0]))
  `WF_ASSERT(a_fill1, alloc_valid_i[1] |=> fill_valid_i[1] && fill_cw_i[1] == $past(alloc_cw_i[1]))
  `WF_ASSERT_NEVER(a_present_not_release, (rel_present_i & ~rel_sel_q) != '0)

  for (genvar c = 0; c < NumCw; c++) begin : g_ack_check
    `WF_ASSERT_NEVER(a_ack_unexpected, comp_ack_i[c] && !waiting[c])
    `WF_ASSERT_NEVER(a_ack_and_expiry, comp_ack_i[c] && svc_load_i[c])
    `WF_ASSERT_NEVER(a_expiry_before_dat, svc_req_o[c] && dat_q[c])
    `WF_ASSERT_NEVER(a_skip_and_expiry, skip[c] && (svc_req_o[c] || svc_load_i[c]))
  end

endmodule
