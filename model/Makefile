# Murphi models of the retry protocol, checked with rumur

RUMUR ?= rumur
CC ?= cc
BUILD ?= ../build/model
MODELS := rty_link rty_pipe

# Rumur's verifiers need -mcx16 for the lock-free state set
CFLAGS := -std=c11 -O2 -mcx16

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(MODELS): %: $(BUILD)/%
	$(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || (tail -60 $(BUILD)/$@.log; exit 1)
	grep -A3 "^Status" $(BUILD)/$@.log
	grep "states, " $(BUILD)/$@.log

clean:
	rm -rf $(BUILD)
