# =============================================================================
# canonicalize.tcl : keep register encodings as written
# =============================================================================

# FSM extraction is turned off for every register. On the snoop engine's slot
# index registers it builds tables over hundreds of select inputs and does not
# finish, and the state enums of the package already carry their encodings.
setattr -set fsm_encoding {"none"} w:*
