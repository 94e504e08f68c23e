# FTQ unit testbench

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/ftq
FTQ_BUILD_DIR := $(BUILD_DIR)
VERILATOR ?= verilator
VERILATOR_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

.PHONY: test build

test: test-ftq

build: build-ftq

include $(ROOT)/dv/unit/ftq/ftq.mk
