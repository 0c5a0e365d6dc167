// Sizes of the proofs of ingress and the tracker table, far below either build.
package wf_cfg_pkg;

  localparam bit LargeBuild = 1'b0;

  // AGENTS AND FILTER
  localparam int unsigned NumAgents = 4;
  localparam int unsigned SfWays = 2;
  localparam int unsigned SfSets = 16;

  // TRACKERS
  localparam int unsigned NumTrk = 4;
  localparam int unsigned NumHoffTrk = 1;
  localparam int unsigned NumBinvTrk = 1;
  localparam int unsigned NumRcvTrk = 1;
  localparam int unsigned NumCw = 2;
  localparam int unsigned WaitDepth = 3;

  // DATA PATH
  localparam int unsigned WbDepth = 2;

  // CREDITS
  localparam int unsigned ReqReadCredits = 1;
  localparam int unsigned ReqWbCredits = 1;
  localparam int unsigned DatInCredits = 2;

endpackage
