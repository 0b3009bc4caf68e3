# the first layout missed hold at BC by 4.5 ps on register to macro paths
# after detailed routing, so the hold repairs keep 20 ps in hand
export HOLD_SLACK_MARGIN = 20
