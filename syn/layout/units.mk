# PORT DELAYS (ns)
# A neighbour that drives from a flop, a voter or one gate leaves 80 % of the cycle, and a neighbour that
# registers at once asks for the same. The minimum input delay is the clock-to-output time of the driving
# flop after the same clock tree. Chip pins keep the 30 % of the top-level constraints.
default_INPUT_MAX  = 2.5
default_INPUT_MIN  = 0.5
default_OUTPUT_MAX = 2.5
default_OUTPUT_MIN = 0.0
default_DENSITY    = 0.60
pin_max            = 3.75

# CORE SIDE (um)
# Sized for about 45 % cell utilization, or for the ports two tracks apart where those need more edge.
timing_CORE      = 100
i2c_target_CORE  = 100
regfile_CORE     = 2700
aligner_CORE     = 1300
calib_CORE       = 1450
select_CORE      = 1800
best_choice_CORE = 1100
stc_CORE         = 900
repeater_CORE    = 850
ae_CORE          = 1900
packer_CORE      = 1500
alloc_CORE       = 460
buffer_CORE      = 1420
outfmt_CORE      = 480

# Chip pins
timing_LATE_INPUTS     = fc_word* fc_strobe
timing_LATE_INPUT_MAX  = $(pin_max)
aligner_LATE_INPUTS    = lane_word* lane_valid*
aligner_LATE_INPUT_MAX = $(pin_max)

# The read request is formed from the registered response within the same cycle. The formatter keeps
# 3 ns for it after its input delay, and the buffer has the remaining 7 ns for the pop.
outfmt_LATE_OUTPUTS    = out_word* out_strobe rd_req*
outfmt_LATE_OUTPUT_MAX = 7.0
buffer_LATE_INPUTS     = rd_req*
buffer_LATE_INPUT_MAX  = 5.5

# The injection register clears in the cycle its word is written, so the buffer's report of the write
# reaches the register file's load within the cycle. The buffer keeps 5.5 ns for it and the register file
# the remaining 7 ns.
buffer_LATE_OUTPUTS     = inject_done
buffer_LATE_OUTPUT_MAX  = 7.0
regfile_LATE_INPUTS     = inject_done
regfile_LATE_INPUT_MAX  = 5.5

# SETTINGS OF ONE UNIT
unit_setting = $(if $(filter undefined,$(origin $(1)_$(2))),$(default_$(2)),$($(1)_$(2)))

unit_sdc_env = UNIT_INPUT_MAX=$(call unit_setting,$(1),INPUT_MAX) UNIT_INPUT_MIN=$(call unit_setting,$(1),INPUT_MIN) \
  UNIT_OUTPUT_MAX=$(call unit_setting,$(1),OUTPUT_MAX) UNIT_OUTPUT_MIN=$(call unit_setting,$(1),OUTPUT_MIN) \
  UNIT_LATE_INPUTS='$($(1)_LATE_INPUTS)' UNIT_LATE_INPUT_MAX='$($(1)_LATE_INPUT_MAX)' \
  UNIT_LATE_OUTPUTS='$($(1)_LATE_OUTPUTS)' UNIT_LATE_OUTPUT_MAX='$($(1)_LATE_OUTPUT_MAX)'
