// The criticality program with CRIT_TOTAL_THRESH at 255 and the largest
// stall, whose sum cannot exceed it
// #tb: commit_stall 127 127
// #tb: reg_write 010 255
// #tb: first_source @crit_target dec 1 7
// #tb: first_source @return_a dec 1 3
// #tb: first_source @return_b dec 1 3
#include "crit_thrash.S"
