/* A random branch three calls deep. Whichever way it is mispredicted, the wrong path
   returns twice and calls, so it pops the two top entries of the return stack and
   pushes over the second one. After the repair the correct path returns through both. */
#define ITERATIONS 600
#define LFSR_SEED 0x1d872b41

#include "ras_wrong_path.inc"

  FRAME level_b, level_c
  LFSR_BRANCH level_c

  /* Long enough that the wrong path is still inside it when the redirect arrives */
  LONG_LEAF 24
