from search_straddle import main

main((4000.0, 3750))
