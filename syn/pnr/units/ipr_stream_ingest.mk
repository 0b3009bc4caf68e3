# every register behind the sample ports needs hold buffers against the tree
export HOLD_BUFFER_PERCENT = 100
