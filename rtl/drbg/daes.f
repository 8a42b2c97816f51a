cm_daes_sbox.v
cm_daes_round.v
cm_daes_key.v
cm_daes.v
