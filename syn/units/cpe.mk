# The RAM macros' data inputs need 50 ps of hold at the fast corner, which
# the repair at the default margin left 4.8 ps short on a flop feeding a
# look-ahead RAM directly, so hold is repaired with a margin here.
export HOLD_SLACK_MARGIN = 20
