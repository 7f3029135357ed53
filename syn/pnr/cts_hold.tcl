# Hook of the flow after its clock tree step (POST_CTS_TCL), for a piece whose hold repair must
# aim further above zero than HOLD_SLACK_MARGIN (the margin of the flow's own repairs) and whose
# repair to that aim needs more buffers than repair_timing allows by default (20 % of the
# instances): a second hold repair to ERS_CTS_HOLD_MARGIN ps with ERS_CTS_HOLD_BUFFERS percent
# of buffers at the most, then the placement legalized again, as the clock tree step does after
# its own repair. syn/config.mk sets it for the pieces that need it and says why.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(ERS_CTS_HOLD_MARGIN) \
  -max_buffer_percent $::env(ERS_CTS_HOLD_BUFFERS) -verbose
detailed_placement
check_placement -verbose
