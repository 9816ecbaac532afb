# Shared by the unit benches. Included from the top Makefile ahead of them.

UNIT_RESULT_PKG := dv/common/mfh_unit_result_pkg.sv

# C++ OPTIMISATION
# The last argument of vl_build. The model code of a unit bench is compiled at -O0,
# because its build takes minutes of CPU and its run seconds, and every mutant row
# rebuilds it. The buffer benches run for about a minute and the top-level benches
# for many, so their model code is compiled at -O1, which builds faster than
# Verilator's default -Os and runs faster too.
#
# The Verilator runtime library is compiled at -O2 in every bench. Each assertion
# asks it whether assertions are on, twice in every evaluation, and at -O0 or -Os
# that took a quarter to a third of a bench run. Every bench compiles it with the
# same flags, so the compiler cache builds it once.
UNIT_OPT   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2
BUFFER_OPT := OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O2
TOP_OPT    := OPT_FAST=-O1 OPT_GLOBAL=-O2

# Most files of a top-level model are small, and each compile of one mostly loads the
# precompiled header of 100 MB or more, so Verilator joins them into four files.
# The unit benches have few files, and Verilator does not join them.
TOP_GROUPS := --output-groups 4
