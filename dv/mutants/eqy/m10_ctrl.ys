proc
opt_clean

# The masked copy reads job_dirty & job_valid under the old name. Its port
# is renamed back to job_dirty, so that both copies share the input.
cd ooe_dcache_ctrl_masked
rename job_dirty job_dirty_masked
rename job_dirty_port job_dirty
cd

equiv_make ooe_dcache_ctrl ooe_dcache_ctrl_masked equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
