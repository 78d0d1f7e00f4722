# Tool commands of the flow

# Simulator
SIM_NAME := poppy
SIM_VERSION_CMD := poppy --version
SIM_UNIT_RUN = poppy sim --top $(1) --cache $(3) --seed $(2)
SIM_UNIT_RANDOM_RUN = poppy sim --top $(1) --cache $(3) --two-state=random:$(2) --two-state-module $(4) --seed $(2)
SIM_RUN = poppy sim --top sph_tb --cache $(2) --two-state=random:$(1) --two-state-module sph_vpu --seed $(1)

# Synthesis front end used as the chip-rules elaboration check
ELAB_CMD = gatesyn lint --top sph_vpu --rules chip --no-latches --portable
ELAB_MODELS_FLAG = --ours
# Warning of a read that can pass the end of a vector, which the elaboration check refuses
ELAB_PAST_END := SV-276

# Synthesis
SYN_NAME := gatesyn
SYN_VERSION_CMD := gatesyn --version

TOOLS_REQUIRED := poppy gatesyn
