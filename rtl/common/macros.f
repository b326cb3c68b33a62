+define+ISL_MACROS
rtl/common/isl_ram_macro.v
rtl/common/isl_ram_rf.v
