# Shared by the unit benches. Included from the top Makefile ahead of them.

UNIT_RESULT_PKG := dv/common/mfh_unit_result_pkg.sv
