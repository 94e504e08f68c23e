# FTQ unit testbench

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/ftq
FTQ_BUILD_DIR := $(BUILD_DIR)
VERILATOR ?= verilator

.PHONY: test build

test: test-ftq

build: build-ftq

include $(ROOT)/dv/unit/ftq/ftq.mk
