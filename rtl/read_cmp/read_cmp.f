rtl/read_cmp/qtm_read_cmp_pkg.sv
rtl/read_cmp/qtm_read_cmp_fetch.sv
rtl/read_cmp/qtm_read_cmp_compare.sv
rtl/read_cmp/qtm_read_cmp_verdict.sv
rtl/read_cmp/qtm_read_cmp_desc.sv
rtl/read_cmp/qtm_read_cmp_release.sv
rtl/read_cmp/qtm_read_cmp_refetch.sv
rtl/read_cmp/qtm_read_cmp.sv
