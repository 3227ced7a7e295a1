// The mid-block program from the micro-op cache, with probes and slow L2
// replies leaving the window after a squash point in an MSHR
// #tb: probe_rate 40
// #tb: axi_delay 40 60
#include "mid_block.S"
