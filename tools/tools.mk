# simulator, synthesis, router and equivalence commands of this installation
SIM_HOOK   := tools/sim.sh
ELAB_HOOK  := tools/elab.sh
SYN_HOOK   := tools/synth.sh
STA_HOOK   := tools/sta.sh
EQ_HOOK    := tools/equiv.sh
SIM_VERSION  = $(shell poppy --version 2>&1 | head -n 1)
SYN_VERSION  = $(shell gatesyn --version 2>&1 | head -n 1)
