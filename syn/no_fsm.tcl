# Keep FSM extraction off

# Mark every wire as no FSM, which the hierarchical pass would otherwise extract
setattr -set fsm_encoding {"none"} w:*
