// Formal build configuration
package shn_cfg_pkg;

  localparam string BuildName = "formal";

  // agents
  localparam int NumCaching = 2;

  // slice resources
  localparam int NumTrk = 4;
  localparam int NumEvict = 2;
  localparam int NumWbb = 2;
  localparam int NumQos = 2;
  localparam int NumStreams = 16;
  localparam int NumAtomic = 2;

  // snoop filter
  localparam int SfSets = 4;
  localparam int SfWays = 1;
  localparam bit SfPrecise = 1'b1;

  // link buffers, in flits
  localparam int ReqBufDepth = 2;
  localparam int RspInDepth = 2;
  localparam int DatInDepth = 2;

  // internal queues, each at the smallest depth its unit accepts
  localparam int IngressRspDepth = 2;
  localparam int SnpJobDepth = 2;
  localparam int AxiArDepth = 2;
  localparam int AxiFwdDepth = 2;
  localparam int AxiWaitDepth = 2;
  localparam int WbbWriteDepth = 2;
  localparam int AtomicWqDepth = 2;
  localparam int SfWqDepth = 2;
  localparam int SweepDepth = 2;

endpackage
