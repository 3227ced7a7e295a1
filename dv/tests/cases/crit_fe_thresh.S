// The criticality program with CRIT_FE_THRESH at 127, which no resteer
// reaches
// #tb: commit_stall 16 16
// #tb: reg_write 008 127
// #tb: first_source @crit_target dec 1 7
// #tb: first_source @return_a dec 1 3
// #tb: first_source @return_b dec 1 3
#include "crit_thrash.S"
