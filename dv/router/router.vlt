`verilator_config
// Keep one copy of each repeated block so the model compiles quickly
no_inline -module "imd_age_arb"
no_inline -module "imd_router_output"
no_inline -module "imd_router_queue"
no_inline -module "imd_fifo"
no_inline -module "imd_credit"
