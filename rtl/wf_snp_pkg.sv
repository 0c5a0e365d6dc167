// Job kinds and mask helpers shared by the modules of the snoop unit.
package wf_snp_pkg;

  import wf_cfg_pkg::*;
  import wf_pkg::*;

  typedef enum logic [1:0] {
    JOB_REQ  = 2'd0,  // optional FWD, then INV
    JOB_BINV = 2'd1,
    JOB_QRY  = 2'd2
  } job_kind_e;

  // Lowest set bit by a prefix OR, so the depth grows with the log of the tracker count
  function automatic trk_mask_t trk_lowest(trk_mask_t mask);
    trk_mask_t below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  function automatic trk_t trk_index(trk_mask_t onehot);
    trk_t idx;
    idx = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (onehot[t]) begin
        idx = idx | trk_t'(t);
      end
    end
    return idx;
  endfunction

  function automatic trk_t trk_first(trk_mask_t mask);
    return trk_index(trk_lowest(mask));
  endfunction

  function automatic agent_t agent_first(agent_mask_t mask);
    agent_t idx;
    logic   found;
    idx   = '0;
    found = 1'b0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (mask[a] && !found) begin
        idx   = agent_t'(a);
        found = 1'b1;
      end
    end
    return idx;
  endfunction

  function automatic agent_mask_t agent_onehot(agent_t agent);
    agent_mask_t mask;
    mask = '0;
    mask[agent] = 1'b1;
    return mask;
  endfunction

endpackage
