--error-limit=200
-Werror
-Wextra
