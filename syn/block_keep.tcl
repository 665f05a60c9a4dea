# Black boxes of the top run

# The keep-size pass needs a cost for every instanced module and has none for a black box.
# We mark each black box as kept, which the pass counts as zero cells in its parent.
foreach block [env_var_or_empty SYNTH_BLACKBOXES] {
  setattr -mod -set keep_hierarchy 1 =$block
}
