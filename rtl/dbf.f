rtl/dbf/kul_dbf_pkg.sv
rtl/dbf/kul_dbf_filter.sv
rtl/dbf/kul_dbf_params.sv
rtl/dbf/kul_dbf_wb.sv
rtl/dbf/kul_dbf_chain.sv
rtl/dbf/kul_dbf_core.sv
rtl/dbf/kul_dbf.sv
