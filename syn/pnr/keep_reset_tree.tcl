# The flops of the reset tree are alike, so synthesis would merge them into one flop per
# stage. We keep them apart, because each leaf drives the reset pins of its own unit.
setattr -set keep 1 mtp_rst_tree*/t:*dff*
