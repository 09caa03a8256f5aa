-Werror
