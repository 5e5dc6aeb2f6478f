# Reference model sources for benches that link it over DPI
MODEL_DIR    := $(CURDIR)/dv/model
MODEL_SRCS   := $(addprefix $(MODEL_DIR)/,aa_common.c aa_cluster.c aa_network.c aa_exp.c \
                  aa_control.c aa_regs.c aa_crc.c aa_model_dpi.c aa_shower.c)
MODEL_CFLAGS := -I$(MODEL_DIR)
