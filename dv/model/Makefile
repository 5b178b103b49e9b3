# Reference model command-line encoder
BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -O2 -Wall -Wextra -std=gnu11
SRC := $(wildcard *.c)
HDR := $(wildcard *.h)

.PHONY: all clean

all: $(BUILD)/kul_model

$(BUILD)/kul_model: $(SRC) $(HDR)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -DKUL_MODEL_MAIN -o $@ $(SRC) -lm

clean:
	rm -f $(BUILD)/kul_model
