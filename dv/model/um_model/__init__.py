# Urmia-MDP reference model
