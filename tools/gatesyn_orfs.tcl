# Synthesis rules for the layout flow

# Keep every register in its written polarity, for the equivalence checker
set_design_rules -same_polarity
