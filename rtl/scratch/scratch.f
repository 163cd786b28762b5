rtl/scratch/mhj_scratch_pkg.sv
rtl/scratch/mhj_page_alloc_owner.sv
rtl/scratch/mhj_page_alloc.sv
