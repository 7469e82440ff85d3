# ============================================================================
# builds.mk : shipped builds with top, file list and parameters
# ============================================================================

BUILDS        := full layout single

full_TOP      := mnd_llc
full_LIST     := rtl/mnd_llc.f
full_PARAMS   :=

layout_TOP    := mnd_llc
layout_LIST   := rtl/mnd_llc.f
layout_PARAMS := NUM_SLICES=2 NUM_SETS=64 NUM_MEM_PORTS=1

single_TOP    := mnd_llc
single_LIST   := rtl/mnd_llc.f
single_PARAMS := NUM_PORTS=1 NUM_SLICES=1 NUM_MEM_PORTS=1
