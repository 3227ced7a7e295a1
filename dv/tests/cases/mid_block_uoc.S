// The mid-block program once its loop is resident in the micro-op cache,
// with random probes and slow L2 replies: a probe that drops the line after
// a redirecting instruction from the instruction cache leaves that window in
// an outstanding MSHR when the squash arrives
// #tb: probe_rate 40
// #tb: axi_delay 40 60
#include "mid_block.S"
