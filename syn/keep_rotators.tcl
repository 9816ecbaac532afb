# Keep every rotator a module of its own, so its cell area can be read from
# the synthesis statistics.
setattr -mod -set keep_hierarchy 1 mfh_rotator*
