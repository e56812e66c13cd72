// Port checker binding

bind sx_ldpc_inline sx_port_chk u_sx_port_chk (.*);
