// ============================================================================
// atq_bfm_pkg.sv : bus-functional model classes
// ============================================================================
`timescale 1ns / 1ps
package atq_bfm_pkg;

  `include "atq_axis_src.sv"
  `include "atq_axis_sink.sv"
  `include "atq_apb_master.sv"

endpackage
