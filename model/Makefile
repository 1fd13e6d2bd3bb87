# Murphi models of the page protocol and the metadata pipeline (rumur)
BUILD ?= build
MODELS := page_protocol meta_pipeline

.PHONY: all
all: $(addprefix $(BUILD)/,$(addsuffix .pass,$(MODELS)))

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur $< --output $@

$(BUILD)/%.bin: $(BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread

# A model passes only when the checker finishes and reports no error
$(BUILD)/%.pass: $(BUILD)/%.bin
	timeout 300 ./$< > $(BUILD)/$*.log 2>&1; status=$$?; \
	  tail -4 $(BUILD)/$*.log; \
	  test $$status -eq 0 && grep -q "No error found" $(BUILD)/$*.log
	touch $@
