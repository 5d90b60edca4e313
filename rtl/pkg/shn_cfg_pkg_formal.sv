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

endpackage
