`include "ipr_defs.vh"

// records of two header and two entry beats keep the runs short
`undef IPR_REC_BEATS
`define IPR_REC_BEATS 4
