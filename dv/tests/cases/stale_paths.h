// Two ways into a site at s3 that leave TAGE and ITTAGE different histories.
// The site sees a0 = 1 and t1 = s4 on the taken path, a0 = 0 and t1 = s5 on
// the other, and returns to the caller of the path. Both paths are longer
// than the first three TAGE histories, which then see nothing of the code
// before the path.
#define PATH_BLOCKS 20

// PATH_BLOCKS taken branches. The history ends in that many taken blocks and
// the jr.
  .macro path_taken_body
  .option push
  .option norvc
  .rept PATH_BLOCKS
  beqz zero, 1f
  nop
1:
  .endr
  li a0, 1
  mv t1, s4
  jr s3
  .option pop
  .endm

// PATH_BLOCKS blocks of two windows, each ending in a branch that is never
// taken. The history ends in that many not-taken blocks and the jr.
  .macro path_fall_body
  .option push
  .option norvc
  .balign 64
  .rept PATH_BLOCKS
  .rept 15
  add a6, a6, a7
  .endr
  bnez zero, 2f
  .endr
  li a0, 0
  mv t1, s5
  jr s3
2:
  ret
  .option pop
  .endm

// The paths in the order given, n times, then the biasing path count times
  .macro train_site n, bias, count, paths:vararg
  li s2, \n
1:
  .irp path, \paths
  call \path
  .endr
  addi s2, s2, -1
  bnez s2, 1b
  li s2, \count
2:
  call \bias
  addi s2, s2, -1
  bnez s2, 2b
  .endm
