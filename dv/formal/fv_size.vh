// Formal size set: the layout size with an 8-flit buffer, 4 push slots and
// 16 tracker entries

`include "glc_defines.vh"

// Read ahead of the units in one compilation unit, so that these sizes
// stand when each unit includes the defines again behind their guard
`undef GLC_BUF_FLITS
`define GLC_BUF_FLITS 8
`undef GLC_BUF_IDX_W
`define GLC_BUF_IDX_W 3
`undef GLC_PUSH_SLOTS
`define GLC_PUSH_SLOTS 4
`undef GLC_PUSH_SLOT_W
`define GLC_PUSH_SLOT_W 2
`undef GLC_HT_ENTRIES
`define GLC_HT_ENTRIES 16
`undef GLC_HT_IDX_W
`define GLC_HT_IDX_W 4
`undef GLC_RT_ENTRIES
`define GLC_RT_ENTRIES 16
`undef GLC_RT_IDX_W
`define GLC_RT_IDX_W 4
