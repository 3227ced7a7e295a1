# Layout hook before the final report: the sign-off script sets the port
# clock's latency for each corner itself
align_virtual_clocks -stop
