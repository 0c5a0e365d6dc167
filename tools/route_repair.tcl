# The last repair of the stock flow runs on estimated wires, which read the long wires to the
# APB outputs about twice as slow as extraction, so hold there can fail after routing. laypnr
# repairs the routed design on extracted parasitics, routes the change and keeps a round only if
# it helps.
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)]
