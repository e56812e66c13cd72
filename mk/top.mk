# Shipped tops

LINT_TOPS += sx_ldpc_inline
ELAB_TOPS += sx_ldpc_inline
