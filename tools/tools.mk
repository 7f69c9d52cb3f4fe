# =============================================================================
# tools.mk
# Commands of the synthesis tool used by the Makefile
# =============================================================================

REQUIRED_TOOLS += gatesyn

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

# The macro models are read as trusted sources and kept as black boxes, so
# their bodies are neither built nor judged. Assertions are ignored under the
# chip rules.
ELAB_MACROS := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

elab_command = gatesyn lint --rules chip --no-latches --portable $(ELAB_MACROS) \
  --top $(call build_top,$1) $(call build_options,$1) -f $(call build_list,$1)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# Slow-corner synthesis of one build into build/synth/NAME. The run fails on a
# constraint that was not applied, an unreadable report, negative setup slack
# at a data end, negative recovery slack or an untimed register reset.
SYNTH_SDC     ?= syn/ccd_top.sdc
SYNTH_THREADS ?= 2

synth_command = SYNTH_THREADS=$(SYNTH_THREADS) tools/synth.sh build/synth/$1 $(call build_top,$1) $(SYNTH_SDC) \
  $(call build_list,$1) $(call build_options,$1)

include tools/sim2.mk
include tools/pnr.mk
include tools/gate.mk
