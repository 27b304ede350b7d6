# The write bus of a banked RAM reaches every bank, and merged mask bits make
# single nets of a thousand macro pins, which repair leaves unbuffered without
# a fan-out limit. It is set here and not in the constraints, because in
# synthesis it took the full block's ideal-clock slack from -213 ps to -690 ps.
set_max_fanout 32 [current_design]
