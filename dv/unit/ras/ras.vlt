`verilator_config
// The testbench reads the free page count to check that every page comes back
public_flat_rw -module "al_ras_pages" -var "ras_fl_count_q"
