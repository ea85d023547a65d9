// Build configuration: gw46 with quarter-size tables, used for layout
package sme_cfg_pkg;

  localparam bit DualStack = 1'b1;
  localparam int unsigned AddrWidth = 128;

  // classifier tables
  localparam int unsigned BankRows = 32;
  localparam int unsigned NumPolicies = 1024;

  // SA tables
  localparam int unsigned NumSas = 4096;
  localparam int unsigned SadRows = 512;

endpackage
