-F dh_demod.f
-F ram/models/models.f
