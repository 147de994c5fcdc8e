# Unit-by-unit layout at layout size, with the proof of each routed netlist

PNR_TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_CORES ?= $(shell nproc)
PNR_UNITS ?= waf ingress decision ctrl dict_lookup score lane_sched hash tokenizer normalizer framer h2 byte_arbiter
PNR = PNR_CORES=$(PNR_CORES) $(PNR_TOOLS_DIR)/pnr.sh

# A unit's RTL against an earlier revision's, both ways at layout size
EQ_RELEASE = $(PNR_TOOLS_DIR)/eq_release.sh
