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
