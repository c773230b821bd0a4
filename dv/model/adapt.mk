# Threshold adaptation figure from the reference model, outside CI

ADAPT_FIGURE_DIR := $(or $(BUILD_DIR),build)/adapt_figure
ADAPT_FIGURE_CC ?= cc
ADAPT_FIGURE_CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror -Idv/model
ADAPT_FIGURE_ARGS ?=

.PHONY: adapt-figure

$(ADAPT_FIGURE_DIR)/adapt_figure: dv/model/adapt_figure.c dv/model/brc_model.c dv/model/brc_model.h
	@mkdir -p $(@D)
	$(ADAPT_FIGURE_CC) $(ADAPT_FIGURE_CFLAGS) -o $@ dv/model/adapt_figure.c dv/model/brc_model.c -lm

# Arguments: words (default 6000) and the first channel seed (default 1)
adapt-figure: $(ADAPT_FIGURE_DIR)/adapt_figure
	$< $(ADAPT_FIGURE_ARGS)
