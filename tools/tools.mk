# simulator, synthesis, router and equivalence commands of this installation
SIM_HOOK   := tools/sim.sh
ELAB_HOOK  := tools/elab.sh
SYN_HOOK   := tools/synth.sh
STA_HOOK   := tools/sta.sh
EQ_HOOK    := tools/equiv.sh
PNR_HOOK   := tools/pnr.sh
GL_HOOK    := tools/gl_sim.sh
SIM_VERSION  = $(shell poppy --version 2>&1 | head -n 1)
SYN_VERSION  = $(shell gatesyn --version 2>&1 | head -n 1)
# slow-corner cell and macro libraries, as the synthesis hook reads them
SYN_LIBERTY = $(shell . tools/libs.sh && echo $$corner_libs $$(macro_libs $(SYN_MACROS)))
