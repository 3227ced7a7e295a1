// Taken overrides at a stale bnez whose first halfword is the upper half of
// a real jalr. Under ASID 1 each site has a bnez at B + 0x6e, trained as in
// stale_split_taken. Under ASID 2 a jalr at B + 0x6c jumps to the xor right
// after it, at B + 0x70, where the bnez's last halfword was.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 26
// #tb: max_cycles 1000000
#define OVERRIDE_SITES R0, R1, R2, R3, R4, R5, R6, R7, R8, R9, R10, R11, R12, R13, R14, R15, R16, R17, R18, R19, R20, R21, R22, R23, R24, R25
#define SITE_COUNT 26
#include "stale_split_taken.h"
