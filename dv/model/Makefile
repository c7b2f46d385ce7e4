BUILD ?= ../../build/model
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -pedantic
AR ?= ar

LIB_SRCS := udc_model_cfg.cpp udc_model_group.cpp udc_model_rc.cpp udc_model_bits.cpp \
            udc_model_slice.cpp udc_model_enc.cpp udc_model_dec.cpp udc_model_check.cpp
LIB_OBJS := $(addprefix $(BUILD)/,$(LIB_SRCS:.cpp=.o))
LIB := $(BUILD)/libudc_model.a
CLI := $(BUILD)/udc_model
TEST := $(BUILD)/test_model

.PHONY: all test clean

all: $(LIB) $(CLI) $(TEST)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: %.cpp | $(BUILD)
	$(CXX) $(CXXFLAGS) -MMD -MP -c $< -o $@

$(LIB): $(LIB_OBJS)
	rm -f $@
	$(AR) rcs $@ $^

$(CLI): $(BUILD)/udc_model_cli.o $(LIB)
	$(CXX) $(CXXFLAGS) $< $(LIB) -o $@

$(TEST): $(BUILD)/test_model.o $(LIB)
	$(CXX) $(CXXFLAGS) $< $(LIB) -o $@

test: $(TEST)
	$(TEST)

clean:
	rm -rf $(BUILD)

-include $(wildcard $(BUILD)/*.d)
