# timing-driven global placement pulled the request registers away from the
# banks under the port budgets (-3.2 ns during placement, -1,318 ps at WC
# after routing), so the store is placed by wire length alone
export GPL_TIMING_DRIVEN = 0
