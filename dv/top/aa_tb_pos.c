/* Cluster means of the reference model for the position tests */
#include "aa_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ubar and vbar (raw features 4 and 5) of one slot of the crossing passed last */
void aa_tb_slot_means(void *model, int slot, int *ubar, int *vbar) {
  const aa_slot *s;
  *ubar = 0;
  *vbar = 0;
  if (slot < 0 || slot >= AA_NUM_CLUS) return;
  s = &((aa_ref *)model)->last.slot[slot];
  *ubar = s->ubar;
  *vbar = s->vbar;
}

#ifdef __cplusplus
}
#endif
