/* A random branch four calls deep. Whichever way it is mispredicted, the wrong path
   returns three times and then calls the long leaf, so it pops the three top entries
   of the return stack and pushes over the third. After the repair the correct path
   returns through all three. */
#define ITERATIONS 300
#define LFSR_SEED 0x2c9e51b7

#include "ras_wrong_path.inc"

  FRAME level_b, level_c
  FRAME level_c, level_d
  LFSR_BRANCH level_d

  /* More windows than the FTQ holds, so the wrong path cannot leave the leaf before
     the redirect */
  LONG_LEAF 56
