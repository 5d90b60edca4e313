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

endpackage
