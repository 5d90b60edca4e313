// Layout build configuration
package shn_cfg_pkg;

  localparam string BuildName = "layout";

  // agents
  localparam int NumCaching = 64;

  // slice resources
  localparam int NumTrk = 128;
  localparam int NumEvict = 32;
  localparam int NumWbb = 16;
  localparam int NumQos = 4;
  localparam int NumStreams = 16;
  localparam int NumAtomic = 8;

  // snoop filter
  localparam int SfSets = 1024;
  localparam int SfWays = 16;
  localparam bit SfPrecise = 1'b0;

endpackage
