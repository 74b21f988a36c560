# =============================================================================
# Makefile : reference model build from its own folder
# =============================================================================

BUILD     := ../../build
MODEL_DIR := .

.DEFAULT_GOAL := model

include model.mk

.PHONY: test

test: model-test
