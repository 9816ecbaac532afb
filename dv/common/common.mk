# Shared by the unit benches. Included from the top Makefile ahead of them.

UNIT_RESULT_PKG := dv/common/mfh_unit_result_pkg.sv

# C++ optimisation of the unit benches. Their builds take minutes of CPU at -O2
# and their runs seconds, and every mutant row rebuilds its bench, so they are
# compiled at -O0. One flag set for every bench also lets the compiler cache share
# the Verilator runtime objects between them.
UNIT_CFLAGS := -CFLAGS -O0
