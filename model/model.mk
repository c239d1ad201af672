# Protocol models (run outside CI)

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= build/model
MODEL_JOBS ?= 4

.PHONY: model
model:
	MODEL_JOBS=$(MODEL_JOBS) bash $(MODEL_DIR)/run.sh $(MODEL_BUILD)
