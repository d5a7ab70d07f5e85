from .vectors import main

main()
