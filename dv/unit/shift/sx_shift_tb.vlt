`verilator_config

// Keep one copy of the slice code, which cuts the build time by half
no_inline -module "sx_shift_slice"
