// Sharer field codec: exact vector in the small build, four pointers or a coarse vector in the large.
`include "wf_assert.svh"

module wf_sharer_codec
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input  sharer_t     sharers_i,
    input  agent_t      agent_i,
    input  agent_mask_t mask_i,       // agents to encode
    output sharer_t     add_o,
    output sharer_t     remove_o,
    output logic        listed_o,     // agent_i listed exactly
    output agent_mask_t expand_o,
    output agent_mask_t broadcast_o,
    output sharer_t     encode_o
);

  assign broadcast_o = '1;

  if (!LargeBuild) begin : g_exact

    // EXACT VECTOR
    assign add_o    = sharers_i | (sharer_t'(1) << agent_i);
    assign remove_o = sharers_i & ~(sharer_t'(1) << agent_i);
    assign listed_o = sharers_i[agent_i];
    assign expand_o = agent_mask_t'(sharers_i);
    assign encode_o = sharer_t'(mask_i);

  end else begin : g_pointer

    localparam int unsigned PtrW = 1 + AgentW;
    localparam int unsigned GroupSize = NumAgents / CoarseW;
    localparam int unsigned GroupW = $clog2(CoarseW);
    localparam int unsigned CoarseBit = SharerW - 1;

    typedef struct packed {
      logic   valid;
      agent_t agent;
    } pointer_t;

    pointer_t    [NumSharerPtrs-1:0] ptr;
    logic                            coarse;
    logic        [      CoarseW-1:0] coarse_vec;
    logic        [NumSharerPtrs-1:0] match;
    logic        [NumSharerPtrs-1:0] free;
    logic        [NumSharerPtrs-1:0] first_free;
    logic        [      CoarseW-1:0] agent_group;
    logic        [      CoarseW-1:0] ptr_groups;
    agent_mask_t                     ptr_mask;

    // FIELDS
    always_comb begin
      for (int unsigned k = 0; k < NumSharerPtrs; k++) begin
        ptr[k]   = sharers_i[k*PtrW+:PtrW];
        match[k] = ptr[k].valid && (ptr[k].agent == agent_i);
        free[k]  = !ptr[k].valid;
      end
    end

    assign coarse      = sharers_i[CoarseBit];
    assign coarse_vec  = sharers_i[CoarseW-1:0];
    assign first_free  = free & ~(free - NumSharerPtrs'(1));
    assign agent_group = CoarseW'(1) << agent_i[AgentW-1-:GroupW];

    always_comb begin
      ptr_groups = '0;
      ptr_mask   = '0;
      for (int unsigned k = 0; k < NumSharerPtrs; k++) begin
        if (ptr[k].valid) begin
          ptr_groups[ptr[k].agent[AgentW-1-:GroupW]] = 1'b1;
          ptr_mask[ptr[k].agent] = 1'b1;
        end
      end
    end

    // ADD
    // A fifth sharer turns the field into the coarse vector.
    always_comb begin
      add_o = sharers_i;
      if (coarse) begin
        add_o[CoarseW-1:0] = coarse_vec | agent_group;
      end else if (match == '0) begin
        if (free != '0) begin
          for (int unsigned k = 0; k < NumSharerPtrs; k++) begin
            if (first_free[k]) begin
              add_o[k*PtrW+:PtrW] = {1'b1, agent_i};
            end
          end
        end else begin
          add_o = '0;
          add_o[CoarseBit] = 1'b1;
          add_o[CoarseW-1:0] = ptr_groups | agent_group;
        end
      end
    end

    // REMOVE
    always_comb begin
      remove_o = sharers_i;
      if (!coarse) begin
        for (int unsigned k = 0; k < NumSharerPtrs; k++) begin
          if (match[k]) begin
            remove_o[k*PtrW+:PtrW] = '0;
          end
        end
      end
    end

    assign listed_o = !coarse && (match != '0);

    // EXPAND
    always_comb begin
      if (coarse) begin
        for (int unsigned agent = 0; agent < NumAgents; agent++) begin
          expand_o[agent] = coarse_vec[agent/GroupSize];
        end
      end else begin
        expand_o = ptr_mask;
      end
    end

    // ENCODE
    // Up to two agents keep exact pointers (lowest and highest), more go coarse.
    agent_t                    low_agent;
    agent_t                    high_agent;
    agent_mask_t               rest;
    logic        [CoarseW-1:0] mask_groups;

    always_comb begin
      low_agent  = '0;
      high_agent = '0;
      for (int agent = NumAgents - 1; agent >= 0; agent--) begin
        if (mask_i[agent]) begin
          low_agent = agent_t'(agent);
        end
      end
      for (int agent = 0; agent < NumAgents; agent++) begin
        if (mask_i[agent]) begin
          high_agent = agent_t'(agent);
        end
      end
      for (int unsigned group = 0; group < CoarseW; group++) begin
        mask_groups[group] = |mask_i[group*GroupSize+:GroupSize];
      end
    end

    assign rest = mask_i & ~(agent_mask_t'(1) << low_agent) & ~(agent_mask_t'(1) << high_agent);

    always_comb begin
      encode_o = '0;
      if (rest != '0) begin
        encode_o[CoarseBit]   = 1'b1;
        encode_o[CoarseW-1:0] = mask_groups;
      end else if (mask_i != '0) begin
        encode_o[0+:PtrW] = {1'b1, low_agent};
        if (high_agent != low_agent) begin
          encode_o[PtrW+:PtrW] = {1'b1, high_agent};
        end
      end
    end

  end

  // ASSERTIONS
  // The checks read the field by their own decode, so that expand_o is checked as well.
`ifndef SYNTHESIS
  localparam int unsigned CheckPtrW = 1 + AgentW;
  typedef logic [CheckPtrW-1:0] check_ptr_t;

  function automatic check_ptr_t pointer(sharer_t field, int unsigned k);
    return check_ptr_t'(field >> (k * CheckPtrW));
  endfunction

  // The decode uses no branch on the field, so an unknown field gives an unknown result.
  function automatic agent_mask_t holders(sharer_t field);
    agent_mask_t mask;
    logic        coarse_bit;
    logic        pointed;
    check_ptr_t  ptr;
    if (!LargeBuild) begin
      return agent_mask_t'(field);
    end
    coarse_bit = field[SharerW-1];
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      pointed = 1'b0;
      for (int unsigned k = 0; k < NumSharerPtrs; k++) begin
        ptr = pointer(field, k);
        pointed = pointed | (ptr[AgentW] & (ptr[AgentW-1:0] == agent_t'(agent)));
      end
      mask[agent] = (coarse_bit & field[agent/(NumAgents/CoarseW)]) | (!coarse_bit & pointed);
    end
    return mask;
  endfunction

  // No agent in two pointers, and no pointer bits left over in a coarse field
  function automatic logic well_formed(sharer_t field);
    logic       twice;
    logic       leftover;
    check_ptr_t first;
    check_ptr_t second;
    if (!LargeBuild) begin
      return 1'b1;
    end
    twice = 1'b0;
    for (int unsigned j = 0; j < NumSharerPtrs; j++) begin
      for (int unsigned k = j + 1; k < NumSharerPtrs; k++) begin
        first = pointer(field, j);
        second = pointer(field, k);
        twice  = twice | (first[AgentW] & second[AgentW] & (first[AgentW-1:0] == second[AgentW-1:0]));
      end
    end
    leftover = |(field & ~(sharer_t'(1) << (SharerW - 1)) & ~sharer_t'({CoarseW{1'b1}}));
    return (field[SharerW-1] & !leftover) | (!field[SharerW-1] & !twice);
  endfunction

  agent_mask_t agent_bit;

  assign agent_bit = agent_mask_t'(1) << agent_i;
`endif

  `WF_ASSERT_COMB(ExpandMatchesField, expand_o == holders(sharers_i))
  `WF_ASSERT_COMB(AddCovers, ((holders(sharers_i) | agent_bit) & ~holders(add_o)) == '0)
  `WF_ASSERT_COMB(RemoveKeepsOthers, (holders(sharers_i) & ~agent_bit & ~holders(remove_o)) == '0)
  `WF_ASSERT_COMB_IMPLIES(RemoveClearsListed, listed_o, (holders(remove_o) & agent_bit) == '0)
  `WF_ASSERT_COMB_IMPLIES(ListedIsHolder, listed_o, (expand_o & agent_bit) != '0)
  `WF_ASSERT_COMB(EncodeCovers, (mask_i & ~holders(encode_o)) == '0)
  `WF_ASSERT_COMB(EncodeWellFormed, well_formed(encode_o))
  `WF_ASSERT_COMB_IMPLIES(AddWellFormed, well_formed(sharers_i), well_formed(add_o))
  `WF_ASSERT_COMB_IMPLIES(RemoveWellFormed, well_formed(sharers_i), well_formed(remove_o))

endmodule
