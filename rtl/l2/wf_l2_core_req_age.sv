// Age matrix of the core request table, picking the oldest entry of each request mask.
`include "wf_assert.svh"

module wf_l2_core_req_age
  import wf_l2_pkg::*;
#(
    parameter int unsigned NumPick = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_i,
    input core_id_t alloc_id_i,
    input core_mask_t [NumPick-1:0] req_i,
    output core_mask_t [NumPick-1:0] oldest_o
);

  // Row i holds a one in column j when entry i is older than entry j. Columns of free entries
  // are left set, because an entry gets a cleared row when it is allocated.
  core_mask_t [NumCoreReq-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc_i) begin
      for (int unsigned i = 0; i < NumCoreReq; i++) begin
        if (core_id_t'(i) == alloc_id_i) begin
          older_q[i] <= '0;
        end else begin
          older_q[i][alloc_id_i] <= 1'b1;
        end
      end
    end
  end

  // OLDEST REQUESTER
  always_comb begin
    for (int unsigned p = 0; p < NumPick; p++) begin
      for (int unsigned i = 0; i < NumCoreReq; i++) begin
        logic older_request;
        older_request = 1'b0;
        for (int unsigned j = 0; j < NumCoreReq; j++) begin
          older_request = older_request || (req_i[p][j] && older_q[j][i]);
        end
        oldest_o[p][i] = req_i[p][i] && !older_request;
      end
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < NumPick; p++) begin : g_pick_check
    `WF_ASSERT(OldestOne_A, $onehot0(oldest_o[p]))
    `WF_ASSERT(OldestWhenRequest_A, (req_i[p] != '0) == (oldest_o[p] != '0))
  end

  for (genvar i = 0; i < NumCoreReq; i++) begin : g_entry_check
    `WF_ASSERT(NotOlderThanSelf_A, !older_q[i][i])
  end

endmodule
