// ITTAGE overrides at a stale jr whose first halfword is a c.bnez. Under
// ASID 1 each site has a jr at B + 0x64 that goes to one target on one path
// in and to the other on the other path. Under ASID 2 a c.bnez that is never
// taken sits at B + 0x64 and an xor at B + 0x66, where the jr's last
// halfword was.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 26
// #tb: max_cycles 1000000
#define OVERRIDE_SITES Q0, Q1, Q2, Q3, Q4, Q5, Q6, Q7, Q8, Q9, Q10, Q11, Q12, Q13, Q14, Q15, Q16, Q17, Q18, Q19, Q20, Q21, Q22, Q23, Q24, Q25
#define SITE_COUNT 26
#include "stale_split_taken.h"
