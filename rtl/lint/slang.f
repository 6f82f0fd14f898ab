--std 1364-2005
-Wextra
-Werror
