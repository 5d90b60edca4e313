// Small build configuration
package shn_cfg_pkg;

  localparam string BuildName = "small";

  // agents
  localparam int NumCaching = 8;

  // slice resources
  localparam int NumTrk = 48;
  localparam int NumEvict = 16;
  localparam int NumWbb = 8;
  localparam int NumQos = 4;
  localparam int NumStreams = 16;
  localparam int NumAtomic = 8;

  // snoop filter
  localparam int SfSets = 1024;
  localparam int SfWays = 16;
  localparam bit SfPrecise = 1'b1;

  // link buffers, in flits; REQ and RSP cover a credit round trip of
  // two 4-cycle fabric hops so that one flit a cycle can flow
  localparam int ReqBufDepth = 12;
  localparam int RspInDepth = 12;
  localparam int DatInDepth = 12;

  // internal queues
  localparam int IngressRspDepth = 4;
  localparam int SnpJobDepth = 8;
  localparam int AxiArDepth = 8;
  localparam int AxiFwdDepth = 4;
  localparam int AxiWaitDepth = 4;
  localparam int WbbWriteDepth = 4;
  localparam int AtomicWqDepth = 8;
  localparam int SfWqDepth = 4;
  localparam int SweepDepth = 8;

endpackage
