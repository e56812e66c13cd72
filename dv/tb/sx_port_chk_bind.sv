// Port checker binding

`ifndef SX_TB_DUT
`define SX_TB_DUT sx_ldpc_inline
`endif

bind `SX_TB_DUT sx_port_chk u_sx_port_chk (.*);
