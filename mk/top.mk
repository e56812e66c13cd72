# Shipped tops; a top with its own list rtl/<top>.f is linted and read with it

LINT_TOPS += sx_ldpc_inline sx_ldpc_lookaside
ELAB_TOPS += sx_ldpc_inline sx_ldpc_lookaside
