# hold repaired to 15 ps, as routing left the window list macros' data pins up to 7 ps short at BC
export HOLD_SLACK_MARGIN = 15
