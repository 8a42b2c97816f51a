cm_daes.v
