# Protocol models (run outside CI)

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= build/model

.PHONY: model
model:
	bash $(MODEL_DIR)/run.sh $(MODEL_BUILD)
