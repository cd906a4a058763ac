# =============================================================================
# tests_gate.mk
# Top-level tests of the time-aware gates
# =============================================================================

TESTS += top_gate_swap_traffic
top_gate_swap_traffic_F    := $(TOP_TB_F)
top_gate_swap_traffic_TOP  := $(TOP_TB_TOP)
top_gate_swap_traffic_SEEDS := 1
top_gate_swap_traffic_ARGS := +test=gate_swap_traffic +outdir=$(BUILD)/top/top_gate_swap_traffic

TESTS += top_uc3_gate_fit
top_uc3_gate_fit_F      := $(TOP_TB_F)
top_uc3_gate_fit_TOP    := $(TOP_TB_TOP)
top_uc3_gate_fit_SEEDS  := 1
top_uc3_gate_fit_ARGS   := +test=uc3_gate_fit +outdir=$(BUILD)/top/top_uc3_gate_fit

TESTS += top_uc3_six_ports
top_uc3_six_ports_F     := $(TOP_TB_F)
top_uc3_six_ports_TOP   := $(TOP_TB_TOP)
top_uc3_six_ports_SEEDS := 1
top_uc3_six_ports_ARGS  := +test=uc3_six_ports +outdir=$(BUILD)/top/top_uc3_six_ports

TESTS += top_uc3_pfc_gate
top_uc3_pfc_gate_F      := $(TOP_TB_F)
top_uc3_pfc_gate_TOP    := $(TOP_TB_TOP)
top_uc3_pfc_gate_SEEDS  := 1
top_uc3_pfc_gate_ARGS   := +test=uc3_pfc_gate +outdir=$(BUILD)/top/top_uc3_pfc_gate

TESTS += top_r2_1_gate_fit
top_r2_1_gate_fit_F     := $(TOP_TB_F)
top_r2_1_gate_fit_TOP   := $(TOP_TB_TOP)
top_r2_1_gate_fit_SEEDS := 1
top_r2_1_gate_fit_ARGS  := +test=r2_1_gate_fit +outdir=$(BUILD)/top/top_r2_1_gate_fit

TESTS += top_gate_close_in_flight
top_gate_close_in_flight_F     := $(TOP_TB_F)
top_gate_close_in_flight_TOP   := $(TOP_TB_TOP)
top_gate_close_in_flight_SEEDS := 1
top_gate_close_in_flight_ARGS  := +test=gate_close_in_flight \
                                  +outdir=$(BUILD)/top/top_gate_close_in_flight

TESTS += top_gate_pfc_rules
top_gate_pfc_rules_F     := $(TOP_TB_F)
top_gate_pfc_rules_TOP   := $(TOP_TB_TOP)
top_gate_pfc_rules_SEEDS := 1
top_gate_pfc_rules_ARGS  := +test=gate_pfc_rules +outdir=$(BUILD)/top/top_gate_pfc_rules

TESTS += top_gate_rate_commit_opening
top_gate_rate_commit_opening_F     := $(TOP_TB_F)
top_gate_rate_commit_opening_TOP   := $(TOP_TB_TOP)
top_gate_rate_commit_opening_SEEDS := 1
top_gate_rate_commit_opening_ARGS  := +test=gate_rate_commit_opening -GNUM_SUBS=256 \
                                      +outdir=$(BUILD)/top/top_gate_rate_commit_opening

TESTS += top_uc3_sixteen_ports
top_uc3_sixteen_ports_F     := $(TOP_TB_F)
top_uc3_sixteen_ports_TOP   := $(TOP_TB_TOP)
top_uc3_sixteen_ports_SEEDS := 1
top_uc3_sixteen_ports_ARGS  := +test=uc3_sixteen_ports +outdir=$(BUILD)/top/top_uc3_sixteen_ports

TESTS += top_gate_dr24_armed_paused
top_gate_dr24_armed_paused_F     := $(TOP_TB_F)
top_gate_dr24_armed_paused_TOP   := $(TOP_TB_TOP)
top_gate_dr24_armed_paused_SEEDS := 1
top_gate_dr24_armed_paused_ARGS  := +test=gate_dr24_armed_paused \
                                    +outdir=$(BUILD)/top/top_gate_dr24_armed_paused

TESTS += top_gate_line_rate
top_gate_line_rate_F     := $(TOP_TB_F)
top_gate_line_rate_TOP   := $(TOP_TB_TOP)
top_gate_line_rate_SEEDS := 1
top_gate_line_rate_ARGS  := +test=gate_line_rate +outdir=$(BUILD)/top/top_gate_line_rate

TESTS += top_gate_opening_burst
top_gate_opening_burst_F     := $(TOP_TB_F)
top_gate_opening_burst_TOP   := $(TOP_TB_TOP)
top_gate_opening_burst_SEEDS := 1
top_gate_opening_burst_ARGS  := +test=gate_opening_burst +outdir=$(BUILD)/top/top_gate_opening_burst

TESTS += top_gate_response_burst
top_gate_response_burst_F     := $(TOP_TB_F)
top_gate_response_burst_TOP   := $(TOP_TB_TOP)
top_gate_response_burst_SEEDS := 1
top_gate_response_burst_ARGS  := +test=gate_response_burst +outdir=$(BUILD)/top/top_gate_response_burst
