# =============================================================================
# tests.mk : simulation builds and test runs for make test
# =============================================================================
# A build is one Verilator binary: <build>_TOP, <build>_SRC, <build>_PARAMS.
# A run executes a build: <run>_BUILD, <run>_ARGS, optional <run>_TIMEOUT.

PKG := rtl/tnl_pkg.sv

BUILDS :=
RUNS   :=
