# Tool bindings: every other file refers to these variables only
SIM ?= poppy sim
SIM_SEED ?= 1
SIM_FLAGS ?= --seed $(SIM_SEED) --two-state=random:$(SIM_SEED) --timescale 1ns/1ps
SIM_RANDOM_MODULE_FLAG = --two-state-module
SYN ?= gatesyn
SYN_LINT ?= gatesyn lint --rules chip --no-latches
PNR ?= laypnr
EQV ?= eqcheck
