// Build configuration defaults

`ifndef MDN_CFG_SVH
`define MDN_CFG_SVH

`ifndef MDN_CHANNELS
`define MDN_CHANNELS 16
`endif

`ifndef MDN_WAYS
`define MDN_WAYS 8
`endif

`ifndef MDN_GROUP_WIDTH
`define MDN_GROUP_WIDTH 16
`endif

`ifndef MDN_BLOCKS
`define MDN_BLOCKS 4096
`endif

`ifndef MDN_PAGES
`define MDN_PAGES 1024
`endif

`ifndef MDN_CACHE_LINES
`define MDN_CACHE_LINES 512
`endif

`endif
