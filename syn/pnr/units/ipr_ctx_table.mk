# input hold against a clock tree spread over 46 macros needs many buffers
export HOLD_BUFFER_PERCENT = 100
