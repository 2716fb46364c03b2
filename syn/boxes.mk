# Modules left out of a unit's layout
#
# Synthesis keeps each named module as a black box, and syn/cut_boxes.py
# turns the pins of its instances into ports of the unit before layout. A box
# output that drives a port of the unit reaches it through the feed buffer.
# The equivalence check puts the instances back and compares them at their
# pins.
PNR_BOXES_tcms_bank_ctrl = tcms_bank
PNR_BOXES_tcms_scoreboard = tcms_sb_tags tcms_sb_match tcms_sb_issue
PNR_FEED_BUFFER = BUFx2_ASAP7_75t_R A Y
PNR_BOXES_tcms_core = tcms_scoreboard tcms_bank_ctrl tcms_update
PNR_BOXES_tcms_top = tcms_intake tcms_hash tcms_core tcms_epoch tcms_drain tcms_reporter tcms_regs
PNR_BOXES_tcms_lpm_top = tcms_lpm_hash tcms_lpm_direct tcms_lpm_segment tcms_lpm_match \
  tcms_lpm_route tcms_lpm_engine tcms_lpm_regs
