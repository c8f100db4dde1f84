# Line and branch coverage of the RTL, make coverage

COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# Same top-level sources as the testbench build
ifndef TB_RTL
include $(COV_ROOT)/dv/tb/tb.mk
endif
ifndef PCL_RTL
include $(COV_ROOT)/dv/pcl/pcl.mk
endif

COV_JOBS ?= 8
COV_MIN ?= 90
SEED ?= 7

.PHONY: coverage coverage-pcl

# al_kex and al_pcl run after the IPsec engine, and any of them failing fails the target
coverage:
	@COV_TOP_SOURCES="$(TB_RTL) $(TB_CHECKERS) $(TB_CPP)" SEED=$(SEED) COV_JOBS=$(COV_JOBS) \
	  COV_MIN=$(COV_MIN) bash $(COV_ROOT)/dv/cov/run_cov.sh; ipsec=$$?; \
	SEED=$(SEED) COV_JOBS=$(COV_JOBS) COV_MIN=$(COV_MIN) bash $(COV_ROOT)/dv/cov/run_kex_cov.sh; \
	  kex=$$?; \
	PCL_COV_SOURCES="$(PCL_RTL) $(PCL_CHECKERS) $(PCL_PROBE) $(PCL_TB_CPP)" SEED=$(SEED) \
	  COV_JOBS=$(COV_JOBS) COV_MIN=$(COV_MIN) bash $(COV_ROOT)/dv/cov/run_pcl_cov.sh; pcl=$$?; \
	  [ $$ipsec -eq 0 ] && [ $$kex -eq 0 ] && [ $$pcl -eq 0 ]

# al_pcl alone
coverage-pcl:
	@PCL_COV_SOURCES="$(PCL_RTL) $(PCL_CHECKERS) $(PCL_PROBE) $(PCL_TB_CPP)" SEED=$(SEED) \
	  COV_JOBS=$(COV_JOBS) COV_MIN=$(COV_MIN) bash $(COV_ROOT)/dv/cov/run_pcl_cov.sh
